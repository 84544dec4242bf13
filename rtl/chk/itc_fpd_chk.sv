// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the trackers reset on it
module itc_fpd_chk
  import itc_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input rx_cfg_t     ctl_rx_cfg,
    input cmd_t        ctl_rx_cmd,
    input cir_status_t cir_fpd_status,
    input cir_rd_req_t fpd_cir_rd,
    input cir_rd_rsp_t cir_fpd_rd,
    input fpd_result_t fpd_unit_result,
    input fpd_result_t fpd_sts_result,
    input fpd_chan_t   fpd_dem_chan,
    // verilator lint_on UNUSEDSIGNAL
    input logic        passes,
    input logic        interp_done,
    input logic        offset_state,
    input tap_t        taps,
    input tap_t        sb_tap,
    input tap_t        fp_tap,
    input logic        sequence_bank,
    input logic [MAG_W-1:0] threshold_near,
    input logic        read_take,
    input logic        word_valid,
    input logic        peak_write,
    input logic        noise_write,
    input logic        threshold_write,
    input logic        around_write,
    input logic        interp_start,
    input logic        interp_flush,
    input int unsigned interp_latency
);

  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned WORD_STAGES = 4;
  localparam int unsigned AGE_W = 8;

  logic                         started;
  logic                         sequence_done;
  logic                         reported;
  logic                         sts_reported;
  logic                         interpolated;
  logic        [  CHAN_LEN_W:0] chan_sent;
  tap_t                         ahead;
  tap_t                         taps_run;
  tap_t                         peak_tap_run;
  logic        [           7:0] peak_frac_run;
  logic        [           7:0] sequence_frac_run;
  logic        [STS_CHIPS_W-1:0] sequence_chips;
  logic        [           7:0] sequence_floor;
  logic        [CHAN_LEN_W-1:0] chan_window_run;
  // verilator lint_off UNUSEDSIGNAL
  fpd_result_t                  result;
  // verilator lint_on UNUSEDSIGNAL

  // operation tags, a new epoch at every start and abort
  logic        [   EPOCH_W-1:0] epoch;
  logic        [   EPOCH_W-1:0] read_tag        [CIR_RD_LATENCY];
  logic        [   EPOCH_W-1:0] word_tag        [   WORD_STAGES];
  logic        [   EPOCH_W-1:0] chan_tag;
  logic                         interp_running;
  logic        [   EPOCH_W-1:0] interp_tag;
  logic        [     AGE_W-1:0] interp_age;
  logic                         peak_fresh;
  logic                         noise_fresh;
  logic                         threshold_fresh;
  logic                         around_fresh;
  logic                         fp_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started       <= 1'b0;
      sequence_done <= 1'b0;
      reported      <= 1'b0;
      sts_reported  <= 1'b0;
      interpolated  <= 1'b0;
      chan_sent     <= '0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      started       <= 1'b0;
      sequence_done <= 1'b0;
      reported      <= 1'b0;
      sts_reported  <= 1'b0;
      interpolated  <= 1'b0;
      chan_sent     <= '0;
    end else begin
      if (cir_fpd_status.acc_done) begin
        started <= 1'b1;
      end
      if (cir_fpd_status.sts_done) begin
        sequence_done <= 1'b1;
      end
      if (fpd_unit_result.valid) begin
        reported <= 1'b1;
      end
      if (fpd_sts_result.valid) begin
        sts_reported <= 1'b1;
      end
      if (interp_done) begin
        interpolated <= 1'b1;
      end else if (offset_state) begin
        interpolated <= 1'b0;
      end
      if (fpd_dem_chan.valid) begin
        chan_sent <= chan_sent + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      epoch <= epoch + 1'b1;
    end
  end

  assign sequence_chips = STS_CHIPS_W'(ctl_rx_cfg.sts.blocks) * STS_CHIPS_W'(ctl_rx_cfg.code.len);
  assign sequence_floor = sts_fraction_floor(sequence_chips);

  // configuration of the running receive, because a result of the one before can come in the cycle
  // of a start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_run        <= '0;
      peak_tap_run    <= '0;
      peak_frac_run   <= '0;
      sequence_frac_run <= '0;
      chan_window_run <= '0;
    end else if (ctl_rx_cmd.start) begin
      taps_run        <= taps;
      peak_tap_run    <= ctl_rx_cfg.cir.peak_tap;
      peak_frac_run   <= ctl_rx_cfg.fpd.peak_frac;
      sequence_frac_run <= sequence_floor > ctl_rx_cfg.fpd.peak_frac ? sequence_floor : ctl_rx_cfg.fpd.peak_frac;
      chan_window_run <= ctl_rx_cfg.fpd.chan_window;
    end
  end

  // pipeline tag shadows
  always_ff @(posedge clk) begin
    read_tag[0] <= epoch;
    for (int s = 1; s < CIR_RD_LATENCY; s++) begin
      read_tag[s] <= read_tag[s-1];
    end
    word_tag[0] <= read_tag[CIR_RD_LATENCY-1];
    for (int s = 1; s < WORD_STAGES; s++) begin
      word_tag[s] <= word_tag[s-1];
    end
    chan_tag <= read_tag[CIR_RD_LATENCY-1];
  end

  // interpolation job, dropped only by the flush that the unit gives it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_running <= 1'b0;
      interp_tag     <= '0;
      interp_age     <= '0;
    end else if (interp_flush) begin
      interp_running <= 1'b0;
    end else if (interp_start && !interp_running) begin
      interp_running <= 1'b1;
      interp_tag     <= epoch;
      interp_age     <= AGE_W'(1);
    end else if (interp_done) begin
      interp_running <= 1'b0;
    end else if (interp_running) begin
      interp_age <= interp_age + 1'b1;
    end
  end

  // result groups written in this operation, and again for the sequence result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_fresh      <= 1'b0;
      noise_fresh     <= 1'b0;
      threshold_fresh <= 1'b0;
      around_fresh    <= 1'b0;
      fp_fresh        <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort || fpd_unit_result.valid) begin
      peak_fresh      <= 1'b0;
      noise_fresh     <= 1'b0;
      threshold_fresh <= 1'b0;
      around_fresh    <= 1'b0;
      fp_fresh        <= 1'b0;
    end else begin
      peak_fresh      <= peak_fresh || peak_write;
      noise_fresh     <= noise_fresh || noise_write;
      threshold_fresh <= threshold_fresh || threshold_write;
      around_fresh    <= around_fresh || around_write;
      fp_fresh        <= fp_fresh || interp_done;
    end
  end

  // distance of the refined tap after the searchback tap, modulo N
  assign ahead  = (fp_tap >= sb_tap) ? fp_tap - sb_tap : fp_tap + taps_run - sb_tap;
  assign result = fpd_unit_result.valid ? fpd_unit_result : fpd_sts_result;

  // offset from p: the peak within half a symbol of p, then the first path from the peak
  function automatic int half_wrap(input int distance, input int period);
    if (period == 0) return 0;
    return ((distance + period / 2) % period + period) % period - period / 2;
  endfunction

  int offset_peak;
  int offset_path;
  assign offset_peak = half_wrap(int'(result.peak_tap) - int'(peak_tap_run), int'(taps_run));
  assign offset_path = half_wrap(int'(result.fp_tap) - int'(result.peak_tap), int'(taps_run));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_reads_after_done :
  assert property (fpd_cir_rd.req |-> started || cir_fpd_status.acc_done);
  a_sequence_reads :
  assert property (fpd_cir_rd.req && fpd_cir_rd.bank |-> sequence_done && passes && reported);
  a_answer :
  assert property (fpd_cir_rd.req |-> ##2 cir_fpd_rd.valid);
  a_result_once :
  assert property (fpd_unit_result.valid |-> !reported);
  a_sequence_once :
  assert property (fpd_sts_result.valid |-> !sts_reported && reported);
  a_results_apart :
  assert property (!(fpd_unit_result.valid && fpd_sts_result.valid));
  a_interpolated :
  assert property (offset_state |-> interpolated);
  a_refined_near :
  assert property (offset_state |-> ahead <= 10'd3 || ahead == taps_run - 1'b1);
  a_taps_in_range :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> result.fp_tap < taps_run && result.peak_tap < taps_run);
  a_offset_range :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> int'(result.fp_offset) >= -int'(taps_run)
                   && int'(result.fp_offset) <= int'(taps_run) / 2 + 2);
  a_offset_rule :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> int'(result.fp_offset) == offset_peak + offset_path);
  a_path_near_peak :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> offset_path >= -int'(taps_run) / 2 && offset_path <= 3);
  a_offset_tap :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> (int'(result.fp_offset) + int'(peak_tap_run) + int'(taps_run))
                   % int'(taps_run) == int'(result.fp_tap));
  a_fraction_range :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid |-> $signed(
      result.fp_frac
  ) >= -32 && $signed(
      result.fp_frac
  ) <= 31);
  a_threshold_floor :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> ((MAG_W + 8)'(result.threshold) << 8) + (MAG_W + 8)'(8'hff)
                   >= (MAG_W + 8)'(result.peak_mag)
                   * (MAG_W + 8)'(fpd_sts_result.valid ? sequence_frac_run : peak_frac_run));
  a_threshold_near :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> ((MAG_W + 8)'(threshold_near) << 8) + (MAG_W + 8)'(8'hff)
                   >= (MAG_W + 8)'(result.peak_mag) * (MAG_W + 8)'(peak_frac_run)
                   && threshold_near <= result.threshold
                   && (sequence_bank || threshold_near == result.threshold));
  a_chan_count :
  assert property (fpd_dem_chan.valid |-> chan_sent < (CHAN_LEN_W + 1)'(chan_window_run));
  a_chan_last :
  assert property (fpd_dem_chan.valid |-> fpd_dem_chan.last
                   == (chan_sent == (CHAN_LEN_W + 1)'(chan_window_run) - 1'b1));
  a_chan_after_result :
  assert property (fpd_dem_chan.valid |-> reported);

  // no output of an earlier operation
  a_read_current :
  assert property (read_take |-> read_tag[CIR_RD_LATENCY-1] == epoch);
  a_word_current :
  assert property (word_valid |-> word_tag[WORD_STAGES-1] == epoch);
  a_chan_current :
  assert property (fpd_dem_chan.valid |-> chan_tag == epoch);
  a_interp_idle :
  assert property (interp_start |-> !interp_running);
  a_interp_current :
  assert property (interp_done |-> interp_running && interp_tag == epoch);
  a_interp_latency :
  assert property (interp_done |-> int'(interp_age) == interp_latency);
  a_result_current :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> peak_fresh && noise_fresh && threshold_fresh && around_fresh && fp_fresh);

endmodule

bind itc_fpd itc_fpd_chk u_fpd_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_rx_cfg     (ctl_rx_cfg),
    .ctl_rx_cmd     (ctl_rx_cmd),
    .cir_fpd_status (cir_fpd_status),
    .fpd_cir_rd     (fpd_cir_rd),
    .cir_fpd_rd     (cir_fpd_rd),
    .fpd_unit_result(fpd_unit_result),
    .fpd_sts_result (fpd_sts_result),
    .fpd_dem_chan   (fpd_dem_chan),
    .passes         (state >= FPD_PEAK && state <= FPD_OFFSET),
    .interp_done    (interp_done),
    .offset_state   (state == FPD_OFFSET),
    .taps           (taps),
    .sb_tap         (sb_tap),
    .fp_tap         (fp_tap),
    .sequence_bank  (bank),
    .threshold_near (threshold_near),
    .read_take      (cir_fpd_rd.valid && tag_valid[CIR_RD_LATENCY]),
    .word_valid     (word_valid),
    .peak_write     (word_valid && state == FPD_PEAK),
    .noise_write    (state == FPD_NOISE && pass_drained),
    .threshold_write(state == FPD_THRESHOLD),
    .around_write   (cir_fpd_rd.valid && tag_valid[CIR_RD_LATENCY] && state == FPD_VALUE),
    .interp_start   (interp_start),
    .interp_flush   (rx_flush),
    .interp_latency (INTERP_LATENCY)
);
