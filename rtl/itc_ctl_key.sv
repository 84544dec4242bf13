module itc_ctl_key
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         reg_key_write,
    input logic [$clog2(KEY_WORDS)-1:0] reg_key_index,
    input logic [           WORD_W-1:0] reg_wdata,
    input logic [           WORD_W-1:0] reg_wmask,

    input logic [STS_BLOCKS_W-1:0] reg_key_blocks,
    input logic                    seq_key_load,
    input logic                    seq_key_rx_range,

    output sts_key_t ctl_sts_key,
    output logic     key_seq_rx_ok,
    output logic     key_seq_tx_ok,
    output logic     key_seq_turn_ok
);

  localparam int unsigned MARK_W = AES_W + 1;
  localparam logic [MARK_W-1:0] COUNTER_END = MARK_W'(1) << AES_W;

  logic     [WORD_W-1:0] key_q         [KEY_WORDS];
  sts_key_t              staging;
  logic                  key_clear;

  logic     [MARK_W-1:0] mark_q;
  logic     [MARK_W-1:0] tx_end_q;
  logic     [MARK_W-1:0] rx_end_q;
  logic                  blocks_zero_q;
  logic                  tx_above_q;
  logic                  rx_above_q;
  logic                  tx_fits_q;
  logic                  rx_fits_q;
  logic                  rx_after_tx_q;

  // staging words, write only
  for (genvar w = 0; w < KEY_WORDS; w++) begin : g_key
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        key_q[w] <= '0;
      end else if (reg_key_write && 32'(reg_key_index) == w) begin
        key_q[w] <= (key_q[w] & ~reg_wmask) | reg_wdata;
      end
    end
  end

  for (genvar w = 0; w < COUNTER_WORDS; w++) begin : g_staging
    assign staging.key[w*WORD_W+:WORD_W]        = key_q[w];
    assign staging.tx_counter[w*WORD_W+:WORD_W] = key_q[COUNTER_WORDS+w];
    assign staging.rx_counter[w*WORD_W+:WORD_W] = key_q[2*COUNTER_WORDS+w];
  end

  // active copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_sts_key <= '0;
    end else if (seq_key_load) begin
      ctl_sts_key <= staging;
    end
  end

  // high-water mark
  assign key_clear = reg_key_write && 32'(reg_key_index) < KEY_SECRET_WORDS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else if (key_clear) begin
      mark_q <= '0;
    end else if (seq_key_load && reg_key_blocks != '0) begin
      mark_q <= seq_key_rx_range ? rx_end_q : tx_end_q;
    end
  end

  // first stage: range ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_end_q      <= '0;
      rx_end_q      <= '0;
      blocks_zero_q <= 1'b1;
    end else begin
      tx_end_q      <= MARK_W'(staging.tx_counter) + MARK_W'(reg_key_blocks);
      rx_end_q      <= MARK_W'(staging.rx_counter) + MARK_W'(reg_key_blocks);
      blocks_zero_q <= reg_key_blocks == '0;
    end
  end

  // second stage: range checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_above_q    <= 1'b0;
      rx_above_q    <= 1'b0;
      tx_fits_q     <= 1'b0;
      rx_fits_q     <= 1'b0;
      rx_after_tx_q <= 1'b0;
    end else begin
      tx_above_q    <= MARK_W'(staging.tx_counter) >= mark_q;
      rx_above_q    <= MARK_W'(staging.rx_counter) >= mark_q;
      tx_fits_q     <= tx_end_q <= COUNTER_END;
      rx_fits_q     <= rx_end_q <= COUNTER_END;
      rx_after_tx_q <= MARK_W'(staging.rx_counter) >= tx_end_q;
    end
  end

  assign key_seq_rx_ok = blocks_zero_q || (rx_above_q && rx_fits_q);
  assign key_seq_tx_ok = blocks_zero_q || (tx_above_q && tx_fits_q);
  assign key_seq_turn_ok = blocks_zero_q || (tx_above_q && tx_fits_q && rx_after_tx_q && rx_fits_q);

endmodule
