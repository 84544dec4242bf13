module itc_tb_adc_player #(
  parameter int    INDEX       = 0,
  parameter int    DEPTH_LOG2  = 19,
  parameter int    TIME_WIDTH  = 40,
  parameter int    LANES       = 3,
  parameter int    SAMPLE_BITS = 6
) (
  input  logic                              clk,
  input  logic [TIME_WIDTH-1:0]             tb_time_next,
  output logic                              adc_valid,
  output logic [LANES-1:0][SAMPLE_BITS-1:0] adc_i,
  output logic [LANES-1:0][SAMPLE_BITS-1:0] adc_q
);

  typedef struct packed {
    logic                              valid;
    logic [LANES-1:0][SAMPLE_BITS-1:0] q;
    logic [LANES-1:0][SAMPLE_BITS-1:0] i;
  } adc_word_t;

  // written from cocotb
  /* verilator lint_off UNDRIVEN */
  logic                  play_request;
  logic [TIME_WIDTH-1:0] start_time;
  logic [DEPTH_LOG2:0]   length;
  /* verilator lint_on UNDRIVEN */

  adc_word_t           memory[2**DEPTH_LOG2];
  adc_word_t           word;
  logic                play_acknowledge;
  logic                armed;
  logic                playing;
  logic [DEPTH_LOG2:0] address;
  logic [31:0]         play_count;
  string               file_name;

  initial begin
    file_name        = $sformatf("antenna%0d_adc.hex", INDEX);
    play_acknowledge = 1'b0;
    armed            = 1'b0;
    playing          = 1'b0;
    address          = '0;
    play_count       = '0;
  end

  // a request loads the file and arms the start at an exact timebase value, and
  // a request of length zero stops the player
  always @(posedge clk) begin
    if (play_request != play_acknowledge) begin
      play_acknowledge <= play_request;
      if (length != '0) begin
        $readmemh(file_name, memory);
      end
      armed   <= length != '0;
      playing <= 1'b0;
    end else if (armed && tb_time_next == start_time) begin
      armed   <= 1'b0;
      playing <= 1'b1;
      address <= '0;
    end else if (playing) begin
      if (address == length - 1'b1) begin
        playing    <= 1'b0;
        play_count <= play_count + 32'd1;
      end
      address <= address + 1'b1;
    end
  end

  assign word      = memory[address[DEPTH_LOG2-1:0]];
  assign adc_valid = playing && word.valid;
  assign adc_i     = playing ? word.i : '0;
  assign adc_q     = playing ? word.q : '0;

endmodule
