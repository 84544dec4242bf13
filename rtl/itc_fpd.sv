module itc_fpd
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // shared configuration and status structs
    input rx_cfg_t     ctl_rx_cfg,
    input cmd_t        ctl_rx_cmd,
    input cir_status_t cir_fpd_status,
    /* verilator lint_on UNUSEDSIGNAL */

    output cir_rd_req_t fpd_cir_rd,
    input  cir_rd_rsp_t cir_fpd_rd,

    output fpd_result_t fpd_unit_result,
    output fpd_result_t fpd_sts_result,
    output fpd_chan_t   fpd_dem_chan
);

  localparam int unsigned SLOT_W = $clog2(CIR_TAPS_PER_WORD);
  localparam int unsigned INDEX_W = CODE_LEN_W + 1;
  localparam int unsigned SUM_W = MAG_W + 3;
  localparam int unsigned NOISE_W = MAG_W + 8;
  localparam int unsigned FLIGHT = CIR_RD_LATENCY + 4;
  localparam logic BANK_PREAMBLE = 1'b0;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef enum logic [3:0] {
    FPD_IDLE,
    FPD_WAIT,
    FPD_PEAK,
    FPD_NOISE_SETUP,
    FPD_NOISE,
    FPD_THRESHOLD,
    FPD_SEARCH,
    FPD_VALUE_SETUP,
    FPD_VALUE,
    FPD_OFFSET,
    FPD_DONE
  } fpd_state_e;

  fpd_state_e                                     state;
  logic                                           rx_start;
  logic                                           rx_abort;
  logic                                           pass_issue;
  logic                                           pass_drained;
  logic        [     INDEX_W-1:0]                 issue_index;
  logic        [     INDEX_W-1:0]                 issue_count;
  logic        [  CIR_ADDR_W-1:0]                 issue_addr;
  logic        [  CIR_ADDR_W-1:0]                 issue_addr_next;
  logic        [  CIR_ADDR_W-1:0]                 word_last;
  logic        [      FLIGHT-1:0]                 flight;
  logic        [CIR_RD_LATENCY:1]                 tag_valid;
  logic        [CIR_RD_LATENCY:1][CIR_ADDR_W-1:0] tag_addr;
  logic        [CIR_RD_LATENCY:1][CODE_LEN_W-1:0] tag_index;

  // configuration
  tap_t                                           taps;
  tap_t                                           taps_half;
  tap_t                                           peak_tap_cfg;
  logic        [             3:0]                 noise_shift;
  logic        [             3:0]                 len_msb;
  tap_t                                           sb_window;

  // pass parameters
  logic        [             2:0]                 offset;
  tap_t                                           window_last;

  // reductions
  logic                                           word_valid;
  logic        [  CIR_ADDR_W-1:0]                 word_addr;
  logic        [             1:0][     MAG_W-1:0] word_max_mag;
  logic        [             1:0][           2:0] word_max_slot;
  logic        [             1:0][     SUM_W-1:0] word_sum;
  logic                                           word_above;
  logic        [             2:0]                 word_above_slot;
  logic        [       MAG_W-1:0]                 half_mag;
  logic        [             2:0]                 half_slot;

  // results
  logic        [       MAG_W-1:0]                 peak_mag;
  tap_t                                           peak_tap;
  logic        [     NOISE_W-1:0]                 noise_sum;
  logic        [       MAG_W-1:0]                 noise;
  logic        [       MAG_W-1:0]                 threshold;
  logic                                           found;
  tap_t                                           fp_tap;
  cir_val_t    [             2:0]                 fp_val;
  logic signed [    OFFSET_W-1:0]                 fp_offset;
  logic                                           result_valid;

  // setup arithmetic
  logic        [         TAP_W:0]                 noise_block;
  tap_t                                           noise_start;
  tap_t                                           search_start;
  tap_t                                           value_before;
  tap_t                                           value_after;
  logic signed [    OFFSET_W-1:0]                 offset_raw;
  logic        [     MAG_W+8-1:0]                 noise_scaled;
  logic        [     MAG_W+8-1:0]                 peak_scaled;

  assign rx_start     = ctl_rx_cmd.start && !ctl_rx_cmd.abort;
  assign rx_abort     = ctl_rx_cmd.abort;

  assign taps         = {ctl_rx_cfg.code.len, {SLOT_W{1'b0}}};
  assign taps_half    = {1'b0, ctl_rx_cfg.code.len, {(SLOT_W - 1) {1'b0}}};
  assign peak_tap_cfg = ctl_rx_cfg.cir.peak_tap;
  assign word_last    = ctl_rx_cfg.code.len - 1'b1;
  assign sb_window    = (ctl_rx_cfg.fpd.sb_window >= taps) ? taps - 1'b1 : ctl_rx_cfg.fpd.sb_window;

  // noise block length 2^k, never above N/2
  always_comb begin
    len_msb = '0;
    for (int b = 0; b < CODE_LEN_W; b++) begin
      if (ctl_rx_cfg.code.len[b]) begin
        len_msb = 4'(b);
      end
    end
  end

  assign noise_shift = (ctl_rx_cfg.fpd.noise_log2 > len_msb + 4'd2) ? len_msb + 4'd2
      : ctl_rx_cfg.fpd.noise_log2;
  assign noise_block = (TAP_W + 1)'(1) << noise_shift;

  // pass start taps, modulo N
  always_comb begin
    logic [TAP_W+1:0] sum;
    logic signed [TAP_W+1:0] diff;
    sum = (TAP_W + 2)'(peak_tap) + (TAP_W + 2)'(taps_half) - (TAP_W + 2)'(noise_block >> 1);
    noise_start = (sum >= (TAP_W + 2)'(taps)) ? TAP_W'(sum - (TAP_W + 2)'(taps)) : TAP_W'(sum);
    diff = $signed((TAP_W + 2)'(peak_tap)) - $signed((TAP_W + 2)'(sb_window));
    search_start = diff[TAP_W+1] ? TAP_W'(diff + $signed((TAP_W + 2)'(taps))) : TAP_W'(diff);
    value_before = (fp_tap == '0) ? taps - 1'b1 : fp_tap - 1'b1;
    value_after = (fp_tap == taps - 1'b1) ? '0 : fp_tap + 1'b1;
  end

  // reads of the current pass
  assign pass_issue      = state inside {FPD_PEAK, FPD_NOISE, FPD_SEARCH, FPD_VALUE}
      && issue_index < issue_count;
  assign issue_addr_next = (issue_addr == word_last) ? '0 : issue_addr + 1'b1;
  assign pass_drained = !pass_issue && flight == '0;

  assign fpd_cir_rd.req = pass_issue;
  assign fpd_cir_rd.bank = BANK_PREAMBLE;
  assign fpd_cir_rd.addr = issue_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight    <= '0;
      tag_valid <= '0;
    end else begin
      flight       <= rx_abort ? '0 : {flight[FLIGHT-2:0], pass_issue};
      tag_valid[1] <= pass_issue && !rx_abort;
      for (int s = 2; s <= CIR_RD_LATENCY; s++) begin
        tag_valid[s] <= tag_valid[s-1] && !rx_abort;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_issue) begin
      tag_addr[1]  <= issue_addr;
      tag_index[1] <= issue_index[CODE_LEN_W-1:0];
    end
    for (int s = 2; s <= CIR_RD_LATENCY; s++) begin
      if (tag_valid[s-1]) begin
        tag_addr[s]  <= tag_addr[s-1];
        tag_index[s] <= tag_index[s-1];
      end
    end
  end

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= FPD_IDLE;
      issue_index  <= '0;
      issue_count  <= '0;
      issue_addr   <= '0;
      offset       <= '0;
      window_last  <= '0;
      result_valid <= 1'b0;
    end else if (rx_abort) begin
      state        <= FPD_IDLE;
      result_valid <= 1'b0;
    end else if (rx_start) begin
      state        <= FPD_WAIT;
      result_valid <= 1'b0;
    end else begin
      result_valid <= 1'b0;
      if (pass_issue) begin
        issue_index <= issue_index + 1'b1;
        issue_addr  <= issue_addr_next;
      end
      unique case (state)
        FPD_WAIT: begin
          if (cir_fpd_status.acc_done) begin
            state       <= FPD_PEAK;
            issue_index <= '0;
            issue_count <= INDEX_W'(ctl_rx_cfg.code.len);
            issue_addr  <= '0;
            offset      <= '0;
            window_last <= taps - 1'b1;
          end
        end
        FPD_PEAK: begin
          if (pass_drained) begin
            state <= FPD_NOISE_SETUP;
          end
        end
        FPD_NOISE_SETUP: begin
          state <= FPD_NOISE;
          issue_index <= '0;
          issue_count <= INDEX_W'((TAP_W + 1)'(noise_start[SLOT_W-1:0]) + noise_block
              + (TAP_W + 1)'(CIR_TAPS_PER_WORD - 1) >> SLOT_W);
          issue_addr <= noise_start[TAP_W-1:SLOT_W];
          offset <= noise_start[SLOT_W-1:0];
          window_last <= TAP_W'(noise_block - 1'b1);
        end
        FPD_NOISE: begin
          if (pass_drained) begin
            state <= FPD_THRESHOLD;
          end
        end
        FPD_THRESHOLD: begin
          state <= FPD_SEARCH;
          issue_index <= '0;
          issue_count <= INDEX_W'(((TAP_W + 1)'(search_start[SLOT_W-1:0]) + (TAP_W + 1)'(sb_window))
              >> SLOT_W) + 1'b1;
          issue_addr <= search_start[TAP_W-1:SLOT_W];
          offset <= search_start[SLOT_W-1:0];
          window_last <= sb_window;
        end
        FPD_SEARCH: begin
          if (pass_drained) begin
            state <= FPD_VALUE_SETUP;
          end
        end
        FPD_VALUE_SETUP: begin
          state       <= FPD_VALUE;
          issue_index <= '0;
          issue_count <= INDEX_W'(2);
          issue_addr  <= value_before[TAP_W-1:SLOT_W];
        end
        FPD_VALUE: begin
          if (pass_issue) begin
            issue_addr <= value_after[TAP_W-1:SLOT_W];
          end
          if (pass_drained) begin
            state <= FPD_OFFSET;
          end
        end
        FPD_OFFSET: begin
          state        <= FPD_DONE;
          result_valid <= 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // word reductions
  itc_fpd_word #(
      .SUM_W(SUM_W)
  ) u_word (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (rx_abort),
      .valid_m0     (cir_fpd_rd.valid && tag_valid[CIR_RD_LATENCY] && state != FPD_VALUE),
      .data_m0      (cir_fpd_rd.data),
      .addr_m0      (tag_addr[CIR_RD_LATENCY]),
      .index_m0     (tag_index[CIR_RD_LATENCY]),
      .offset       (offset),
      .window_last  (window_last),
      .threshold    (threshold),
      .valid_m4     (word_valid),
      .addr_m4      (word_addr),
      .max_mag_m4   (word_max_mag),
      .max_slot_m4  (word_max_slot),
      .sum_m4       (word_sum),
      .above_m4     (word_above),
      .above_slot_m4(word_above_slot)
  );

  assign half_mag  = (word_max_mag[1] > word_max_mag[0]) ? word_max_mag[1] : word_max_mag[0];
  assign half_slot = (word_max_mag[1] > word_max_mag[0]) ? word_max_slot[1] : word_max_slot[0];

  // pass results
  always_ff @(posedge clk) begin
    if (state == FPD_WAIT) begin
      peak_mag  <= '0;
      peak_tap  <= '0;
      noise_sum <= '0;
      found     <= 1'b0;
    end
    if (word_valid && state == FPD_PEAK && (half_mag > peak_mag || word_addr == '0)) begin
      peak_mag <= half_mag;
      peak_tap <= {word_addr, half_slot};
    end
    if (word_valid && state == FPD_NOISE) begin
      noise_sum <= noise_sum + NOISE_W'(word_sum[0] + word_sum[1]);
    end
    if (state == FPD_THRESHOLD) begin
      found  <= 1'b0;
      fp_tap <= peak_tap;
    end
    if (word_valid && state == FPD_SEARCH && word_above && !found) begin
      found  <= 1'b1;
      fp_tap <= {word_addr, word_above_slot};
    end
  end

  // threshold
  assign noise_scaled = noise * ctl_rx_cfg.fpd.noise_mult;
  assign peak_scaled  = peak_mag * ctl_rx_cfg.fpd.peak_frac;

  always_ff @(posedge clk) begin
    if (state == FPD_NOISE && pass_drained) begin
      noise <= MAG_W'(noise_sum >> noise_shift);
    end
    if (state == FPD_THRESHOLD) begin
      if (noise_scaled >> 4 > (MAG_W + 8)'(MAG_MAX)) begin
        threshold <= MAG_MAX;
      end else if (noise_scaled >> 4 > peak_scaled >> 8) begin
        threshold <= MAG_W'(noise_scaled >> 4);
      end else begin
        threshold <= MAG_W'(peak_scaled >> 8);
      end
    end
  end

  // neighbourhood of the first path
  always_ff @(posedge clk) begin
    if (cir_fpd_rd.valid && tag_valid[CIR_RD_LATENCY] && state == FPD_VALUE) begin
      if (tag_index[CIR_RD_LATENCY] == '0) begin
        fp_val[0] <= cir_fpd_rd.data[value_before[SLOT_W-1:0]];
        if (fp_tap[SLOT_W-1:0] != '0) begin
          fp_val[1] <= cir_fpd_rd.data[fp_tap[SLOT_W-1:0]];
        end
      end else begin
        fp_val[2] <= cir_fpd_rd.data[value_after[SLOT_W-1:0]];
        if (fp_tap[SLOT_W-1:0] == '0) begin
          fp_val[1] <= cir_fpd_rd.data[0];
        end
      end
    end
  end

  // signed offset from the programmed peak tap
  always_comb begin
    logic signed [TAP_W+1:0] wrapped;
    wrapped = $signed((TAP_W + 2)'(fp_tap)) - $signed((TAP_W + 2)'(peak_tap_cfg)) +
        $signed((TAP_W + 2)'(taps_half));
    if (wrapped < 0) begin
      wrapped = wrapped + $signed((TAP_W + 2)'(taps));
    end else if (wrapped >= $signed((TAP_W + 2)'(taps))) begin
      wrapped = wrapped - $signed((TAP_W + 2)'(taps));
    end
    offset_raw = OFFSET_W'(wrapped - $signed((TAP_W + 2)'(taps_half)));
  end

  always_ff @(posedge clk) begin
    if (state == FPD_VALUE && pass_drained) begin
      fp_offset <= offset_raw;
    end
  end

  always_comb begin
    fpd_unit_result           = '0;
    fpd_unit_result.valid     = result_valid;
    fpd_unit_result.peak_tap  = peak_tap;
    fpd_unit_result.peak_mag  = peak_mag;
    fpd_unit_result.noise     = noise;
    fpd_unit_result.threshold = threshold;
    fpd_unit_result.fp_tap    = fp_tap;
    fpd_unit_result.fp_offset = fp_offset;
    fpd_unit_result.fp_frac   = '0;
    fpd_unit_result.fp_val    = fp_val;
  end

  assign fpd_sts_result = '0;
  assign fpd_dem_chan   = '0;

endmodule
