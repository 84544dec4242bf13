module itc_sts
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input rx_cfg_t     ctl_rx_cfg,
    input tx_cfg_t     ctl_tx_cfg,
    input cmd_t        ctl_rx_cmd,
    input cmd_t        ctl_tx_cmd,
    input sts_key_t    ctl_sts_key,
    input logic        sfd_sts_match,
    input fpd_result_t fpd_unit_result,
    input fpd_result_t fpd_sts_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        acq_sts_take,
    input logic        tx_sts_take,

    output sts_code_t   sts_acq_code,
    output sts_code_t   sts_tx_code,
    output sts_result_t sts_ctl_result
);

  localparam int unsigned DIFF_W = OFFSET_W + 1;
  localparam int unsigned NOISE_LOW_W = 13;
  localparam int unsigned NOISE_HIGH_W = MAG_W - NOISE_LOW_W;
  localparam int unsigned PRODUCT_W = MAG_W + STS_PN_W;
  localparam int unsigned PN_FRAC_W = 8;

  logic                                    tx_start;
  logic                                    rx_start;
  logic                                    rx_abort;
  logic                                    rx_flush;

  logic                                    tx_request;
  logic                                    tx_stop;
  logic                                    rx_stop;
  logic                                    core_free;
  logic                                    tx_grant;
  logic        [                AES_W-1:0] tx_counter;
  logic                                    rx_request;
  logic                                    rx_grant;
  logic        [                AES_W-1:0] rx_counter;

  logic                                    core_busy;
  logic                                    core_done;
  logic                                    core_owner_tx;
  logic                                    core_abort;
  logic        [                AES_W-1:0] core_block;

  logic                                    rx_running;
  logic                                    preamble_seen;
  logic signed [             OFFSET_W-1:0] preamble_offset;
  logic                                    check_start;

  logic                                    check_valid_s1;
  logic                                    preamble_seen_s1;
  logic signed [               DIFF_W-1:0] diff_s1;
  logic        [ STS_PN_W+NOISE_LOW_W-1:0] product_low;
  logic        [STS_PN_W+NOISE_HIGH_W-1:0] product_high;
  logic        [ STS_PN_W+NOISE_LOW_W-1:0] product_low_s1;
  logic        [STS_PN_W+NOISE_HIGH_W-1:0] product_high_s1;
  logic signed [             OFFSET_W-1:0] offset_s1;
  logic        [                MAG_W-1:0] peak_s1;
  logic        [                MAG_W-1:0] noise_s1;
  logic                                    check_valid_s2;
  logic                                    agree_s2;
  logic        [            PRODUCT_W-1:0] product_s2;
  logic signed [             OFFSET_W-1:0] offset_s2;
  logic        [                MAG_W-1:0] peak_s2;
  logic        [                MAG_W-1:0] noise_s2;
  logic        [               DIFF_W-1:0] diff_magnitude;
  logic        [            PRODUCT_W-1:0] peak_scaled;
  logic                                    result_valid;
  logic                                    result_consistent;
  logic signed [             OFFSET_W-1:0] result_offset;
  logic        [                MAG_W-1:0] result_peak;
  logic        [                MAG_W-1:0] result_noise;

  // abort wins over start
  assign tx_start = ctl_tx_cmd.start && !ctl_tx_cmd.abort;
  assign rx_start = ctl_rx_cmd.start && !ctl_rx_cmd.abort;
  assign rx_abort = ctl_rx_cmd.abort;
  assign rx_flush = ctl_rx_cmd.start || ctl_rx_cmd.abort;

  // operations never overlap, so a start ends the channel of the other direction, which may
  // still hold a code after a late transmit
  assign tx_stop  = ctl_tx_cmd.abort || rx_start;
  assign rx_stop  = ctl_rx_cmd.abort || tx_start;

  // channels
  itc_sts_chan u_tx_chan (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (tx_start),
      .abort       (tx_stop),
      .blocks      (ctl_tx_cfg.sts.blocks),
      .counter_init(ctl_sts_key.tx_counter),
      .core_grant  (tx_grant),
      .core_done   (core_done && core_owner_tx),
      .core_block  (core_block),
      .core_request(tx_request),
      .core_counter(tx_counter),
      .take        (tx_sts_take),
      .code        (sts_tx_code)
  );

  itc_sts_chan u_rx_chan (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (rx_start),
      .abort       (rx_stop),
      .blocks      (ctl_rx_cfg.sts.blocks),
      .counter_init(ctl_sts_key.rx_counter),
      .core_grant  (rx_grant),
      .core_done   (core_done && !core_owner_tx),
      .core_block  (core_block),
      .core_request(rx_request),
      .core_counter(rx_counter),
      .take        (acq_sts_take),
      .code        (sts_acq_code)
  );

  // core arbitration, transmit first and never in a command cycle, which may end the channel
  assign core_free = !core_busy && !ctl_tx_cmd.start && !ctl_tx_cmd.abort && !ctl_rx_cmd.start
                   && !ctl_rx_cmd.abort;
  assign tx_grant = tx_request && core_free;
  assign rx_grant = rx_request && core_free && !tx_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_owner_tx <= 1'b0;
    end else if (tx_grant || rx_grant) begin
      core_owner_tx <= tx_grant;
    end
  end

  // a job ends with its channel
  assign core_abort = core_owner_tx ? tx_start || tx_stop : rx_start || rx_stop;

  itc_sts_aes u_aes (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (tx_grant || rx_grant),
      .abort    (core_abort),
      .key      (ctl_sts_key.key),
      .block_in (tx_grant ? tx_counter : rx_counter),
      .busy     (core_busy),
      .done     (core_done),
      .block_out(core_block)
  );

  // preamble first path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_running    <= 1'b0;
      preamble_seen <= 1'b0;
    end else if (rx_abort) begin
      rx_running    <= 1'b0;
      preamble_seen <= 1'b0;
    end else if (rx_start) begin
      rx_running    <= 1'b1;
      preamble_seen <= 1'b0;
    end else if (rx_running && fpd_unit_result.valid) begin
      preamble_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_running && fpd_unit_result.valid) begin
      preamble_offset <= fpd_unit_result.fp_offset;
    end
  end

  // consistency check, cancelled by a start as well, which may come without an abort in a unit
  // testbench
  assign check_start = rx_running && fpd_sts_result.valid && !rx_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s1 <= 1'b0;
      check_valid_s2 <= 1'b0;
      result_valid   <= 1'b0;
    end else begin
      check_valid_s1 <= check_start;
      check_valid_s2 <= check_valid_s1 && !rx_flush;
      result_valid   <= check_valid_s2 && !rx_flush;
    end
  end

  // the 16x25 product is split in two partial products and summed in the next stage
  assign product_low  = ctl_rx_cfg.sts.pn_floor * fpd_sts_result.noise[NOISE_LOW_W-1:0];
  assign product_high = ctl_rx_cfg.sts.pn_floor * fpd_sts_result.noise[MAG_W-1:NOISE_LOW_W];

  always_ff @(posedge clk) begin
    if (check_start) begin
      preamble_seen_s1 <= preamble_seen;
      diff_s1          <= DIFF_W'(fpd_sts_result.fp_offset) - DIFF_W'(preamble_offset);
      product_low_s1   <= product_low;
      product_high_s1  <= product_high;
      offset_s1        <= fpd_sts_result.fp_offset;
      peak_s1          <= fpd_sts_result.peak_mag;
      noise_s1         <= fpd_sts_result.noise;
    end
  end

  assign diff_magnitude = diff_s1[DIFF_W-1] ? DIFF_W'(-diff_s1) : DIFF_W'(diff_s1);

  always_ff @(posedge clk) begin
    if (check_valid_s1) begin
      agree_s2   <= preamble_seen_s1 && diff_magnitude <= DIFF_W'(ctl_rx_cfg.sts.tolerance);
      product_s2 <= (PRODUCT_W'(product_high_s1) << NOISE_LOW_W) + PRODUCT_W'(product_low_s1);
      offset_s2  <= offset_s1;
      peak_s2    <= peak_s1;
      noise_s2   <= noise_s1;
    end
  end

  assign peak_scaled = PRODUCT_W'(peak_s2) << PN_FRAC_W;

  always_ff @(posedge clk) begin
    if (check_valid_s2) begin
      result_consistent <= agree_s2 && peak_scaled > product_s2;
      result_offset     <= offset_s2;
      result_peak       <= peak_s2;
      result_noise      <= noise_s2;
    end
  end

  assign sts_ctl_result.valid      = result_valid;
  assign sts_ctl_result.consistent = result_consistent;
  assign sts_ctl_result.fp_offset  = result_offset;
  assign sts_ctl_result.peak_mag   = result_peak;
  assign sts_ctl_result.noise      = result_noise;

endmodule
