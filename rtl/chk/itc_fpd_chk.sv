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
    // verilator lint_on UNUSEDSIGNAL
    input logic        passes,
    input tap_t        taps,
    input tap_t        sb_window
);

  logic started;
  logic reported;
  tap_t back;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started  <= 1'b0;
      reported <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      started  <= 1'b0;
      reported <= 1'b0;
    end else begin
      if (cir_fpd_status.acc_done) begin
        started <= 1'b1;
      end
      if (fpd_unit_result.valid) begin
        reported <= 1'b1;
      end
    end
  end

  // distance of the first path behind the peak, modulo N
  assign back = (fpd_unit_result.peak_tap >= fpd_unit_result.fp_tap)
      ? fpd_unit_result.peak_tap - fpd_unit_result.fp_tap
      : fpd_unit_result.peak_tap + taps - fpd_unit_result.fp_tap;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_reads_in_passes :
  assert property (fpd_cir_rd.req |-> passes && !reported);
  a_reads_after_done :
  assert property (fpd_cir_rd.req |-> started || cir_fpd_status.acc_done);
  a_read_bank :
  assert property (fpd_cir_rd.req |-> fpd_cir_rd.bank == 1'b0);
  a_answer :
  assert property (fpd_cir_rd.req |-> ##2 cir_fpd_rd.valid);
  a_result_once :
  assert property (fpd_unit_result.valid |-> !reported);
  a_first_in_window :
  assert property (fpd_unit_result.valid |-> back <= sb_window);
  a_taps_in_range :
  assert property (fpd_unit_result.valid
                   |-> fpd_unit_result.fp_tap < taps && fpd_unit_result.peak_tap < taps);
  a_offset_range :
  assert property (fpd_unit_result.valid |-> $signed(
      fpd_unit_result.fp_offset
  ) >= -$signed(
      {1'b0, taps >> 1}
  ) && $signed(
      fpd_unit_result.fp_offset
  ) < $signed(
      {1'b0, taps >> 1}
  ));
  a_offset_tap :
  assert property (fpd_unit_result.valid
                   |-> (int'(fpd_unit_result.fp_offset) + int'(ctl_rx_cfg.cir.peak_tap) + int'(taps))
                   % int'(taps) == int'(fpd_unit_result.fp_tap));
  a_threshold_floor :
  assert property (fpd_unit_result.valid
                   |-> ((MAG_W + 8)'(fpd_unit_result.threshold) << 8) + (MAG_W + 8)'(8'hff)
                   >= (MAG_W + 8)'(fpd_unit_result.peak_mag) * ctl_rx_cfg.fpd.peak_frac);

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
    .passes         (state != FPD_IDLE && state != FPD_WAIT),
    .taps           (taps),
    .sb_window      (sb_window)
);
