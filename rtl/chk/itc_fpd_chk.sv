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
    input tap_t        fp_tap
);

  logic                       started;
  logic                       sequence_done;
  logic                       reported;
  logic                       sts_reported;
  logic                       interpolated;
  logic        [CHAN_LEN_W:0] chan_sent;
  tap_t                       ahead;
  // verilator lint_off UNUSEDSIGNAL
  fpd_result_t                result;
  // verilator lint_on UNUSEDSIGNAL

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

  // distance of the refined tap after the searchback tap, modulo N
  assign ahead  = (fp_tap >= sb_tap) ? fp_tap - sb_tap : fp_tap + taps - sb_tap;
  assign result = fpd_unit_result.valid ? fpd_unit_result : fpd_sts_result;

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
  assert property (offset_state |-> ahead <= 10'd3 || ahead == taps - 1'b1);
  a_taps_in_range :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> result.fp_tap < taps && result.peak_tap < taps);
  a_offset_range :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid |-> $signed(
      result.fp_offset
  ) >= -$signed(
      {1'b0, taps >> 1}
  ) && $signed(
      result.fp_offset
  ) < $signed(
      {1'b0, taps >> 1}
  ));
  a_offset_tap :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> (int'(result.fp_offset) + int'(ctl_rx_cfg.cir.peak_tap) + int'(taps))
                   % int'(taps) == int'(result.fp_tap));
  a_fraction_range :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid |-> $signed(
      result.fp_frac
  ) >= -32 && $signed(
      result.fp_frac
  ) <= 31);
  a_threshold_floor :
  assert property (fpd_unit_result.valid || fpd_sts_result.valid
                   |-> ((MAG_W + 8)'(result.threshold) << 8) + (MAG_W + 8)'(8'hff)
                   >= (MAG_W + 8)'(result.peak_mag) * ctl_rx_cfg.fpd.peak_frac);
  a_chan_count :
  assert property (fpd_dem_chan.valid |-> chan_sent < (CHAN_LEN_W + 1)'(ctl_rx_cfg.fpd.chan_window));
  a_chan_last :
  assert property (fpd_dem_chan.valid |-> fpd_dem_chan.last
                   == (chan_sent == (CHAN_LEN_W + 1)'(ctl_rx_cfg.fpd.chan_window) - 1'b1));
  a_chan_after_result :
  assert property (fpd_dem_chan.valid |-> reported);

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
    .fp_tap         (fp_tap)
);
