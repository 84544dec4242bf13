module itc_sts_chan
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic                    abort,
    input logic [STS_BLOCKS_W-1:0] blocks,
    input logic [       AES_W-1:0] counter_init,

    input  logic             core_grant,
    input  logic             core_done,
    input  logic [AES_W-1:0] core_block,
    output logic             core_request,
    output logic [AES_W-1:0] core_counter,

    input  logic      take,
    output sts_code_t code
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = AES_W / WORD_W;

  logic                                active;
  logic                                in_flight;
  logic [STS_BLOCKS_W-1:0]             issued;
  logic [       WORDS-1:0][WORD_W-1:0] counter;
  logic [       WORDS-1:1]             carry;
  logic                                code_valid;
  logic [STS_BLOCKS_W-1:0]             code_block;
  logic [CODE_LEN_MAX-1:0]             code_neg;

  logic                                more;

  assign more         = issued < blocks;
  assign core_request = active && more && !in_flight && !code_valid && carry == '0;
  assign core_counter = counter;

  // channel state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active    <= 1'b0;
      in_flight <= 1'b0;
      issued    <= '0;
    end else if (abort) begin
      active    <= 1'b0;
      in_flight <= 1'b0;
    end else if (start) begin
      active    <= blocks != '0;
      in_flight <= 1'b0;
      issued    <= '0;
    end else if (core_grant) begin
      in_flight <= 1'b1;
      issued    <= issued + STS_BLOCKS_W'(1);
    end else if (core_done) begin
      in_flight <= 1'b0;
    end
  end

  // counter, one 32-bit word per cycle, where carry[i] is the carry into word i
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= '0;
    end else if (start || abort) begin
      carry <= '0;
    end else begin
      for (int word = 1; word < WORDS; word++) begin
        carry[word] <= word == 1 ? core_grant && counter[0] == '1 : carry[word-1] && counter[word-1] == '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      counter <= counter_init;
    end else begin
      if (core_grant) begin
        counter[0] <= counter[0] + WORD_W'(1);
      end
      for (int word = 1; word < WORDS; word++) begin
        if (carry[word]) begin
          counter[word] <= counter[word] + WORD_W'(1);
        end
      end
    end
  end

  // code buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_valid <= 1'b0;
    end else if (start || abort) begin
      code_valid <= 1'b0;
    end else if (core_done && in_flight) begin
      code_valid <= 1'b1;
    end else if (take) begin
      code_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (core_done && in_flight) begin
      code_block <= issued - STS_BLOCKS_W'(1);
      for (int k = 0; k < CODE_LEN_MAX; k++) begin
        code_neg[k] <= core_block[AES_W-1-k];
      end
    end
  end

  assign code.valid = code_valid;
  assign code.block = code_block;
  assign code.neg   = code_neg;

endmodule
