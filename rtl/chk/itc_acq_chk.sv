// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the counter resets on it
module itc_acq_chk
  import itc_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input cmd_t                                 ctl_rx_cmd,
    input acq_stream_t                          acq_unit_stream,
    input acq_detect_t                          acq_trk_detect,
    input acq_stream_t                          stream_next,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [       LANES-1:0]       skip_s3,
    input logic                                 sym_seen,
    input logic                                 active,
    input tap_t                                 sym_taps,
    input logic        [  CODE_LEN_W-1:0]       flag_slot,
    input tap_t                                 span_len,
    input logic        [             1:0]       align,
    input logic        [CODE_LEN_MAX-1:0]       coef_plus,
    input logic        [CODE_LEN_MAX-1:0]       coef_minus,
    input logic                                 arm_valid,
    input logic                                 fill_done,
    input logic                                 scanning,
    input logic                                 dwelling,
    input logic                                 best_valid,
    input tap_t                                 scan_left,
    input logic                                 look_valid,
    input tap_t                                 look_tap,
    input tap_t                                 look_prev,
    input tap_t                                 look_next,
    input logic                                 returned,
    input logic                                 scan_end,
    input logic                                 confirmed,
    input tap_t                                 win_tap,
    input logic                                 phase_ready,
    input logic        [    LED_TS_W-1:0]       phase_ns,
    input logic        [    LED_TS_W-1:0]       period,
    input logic                                 acq_sts_take,
    input logic                                 staged_valid,
    input logic        [STS_BLOCKS_W-1:0]       staged_block,
    input logic        [STS_BLOCKS_W-1:0]       block,
    input logic        [STS_BLOCKS_W-1:0]       blocks,
    input logic        [             2:0]       eps_scale,
    input logic                                 measured_s6,
    input logic        [       LANES-1:0][26:0] energy_s6,
    input logic        [       LANES-1:0][39:0] kappa_mean_s6
);

  localparam int unsigned EPS_SHIFT = 11;
  localparam int unsigned DIFF_W = 41;
  localparam int unsigned COUNT_W = 18;
  localparam int unsigned AGE_W = 11;
  localparam int unsigned OUTPUT_STAGES = 8;

  logic               detected;
  logic [COUNT_W-1:0] sts_lanes;
  logic [COUNT_W-1:0] sts_lanes_next;
  logic [  LANES-1:0] eps_fits;
  logic               scan_confirm;
  logic [  LANES-1:0] lane_seen;
  logic [  AGE_W-1:0] operation_age;
  logic               lag_sent;

  function automatic tap_t tap_step(input tap_t tap, input logic [1:0] advance, input tap_t taps);
    logic [TAP_W:0] sum;
    sum = {1'b0, tap} + (TAP_W + 1)'(advance);
    return sum >= {1'b0, taps} ? tap_t'(sum - {1'b0, taps}) : tap_t'(sum);
  endfunction

  // lanes at or after the first symbol start of the operation
  always_comb begin
    logic seen;
    seen = sym_seen;
    for (int k = 0; k < LANES; k++) begin
      seen = seen || stream_next.lane[k].sym_start;
      lane_seen[k] = seen;
    end
  end

  // scan ends with a confirmed winner
  assign scan_confirm = scanning && returned && scan_end && confirmed;

  // sequence lanes since start
  always_comb begin
    sts_lanes_next = sts_lanes;
    for (int k = 0; k < LANES; k++) begin
      sts_lanes_next = sts_lanes_next + COUNT_W'(acq_unit_stream.lane[k].sts);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_lanes <= '0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      sts_lanes <= '0;
    end else begin
      sts_lanes <= sts_lanes_next;
    end
  end

  // the scaled statistic must fit TL_W bits before it is truncated
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [DIFF_W-1:0] diff;
      logic signed [DIFF_W-1:0] scaled;
      diff = signed'(DIFF_W'({energy_s6[k], EPS_SHIFT'(0)})) - signed'(DIFF_W'(kappa_mean_s6[k]));
      scaled = diff >>> (EPS_SHIFT + int'(eps_scale));
      eps_fits[k] = scaled >= -(DIFF_W'(1) <<< (TL_W - 1)) && scaled < (DIFF_W'(1) <<< (TL_W - 1));
    end
  end

  // cycles since the last start or abort, and whether a lag of this operation has left since
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation_age <= '0;
      lag_sent      <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      operation_age <= AGE_W'(1);
      lag_sent      <= 1'b0;
    end else begin
      if (operation_age != '1) begin
        operation_age <= operation_age + 1'b1;
      end
      if (acq_unit_stream.valid) begin
        lag_sent <= 1'b1;
      end
    end
  end

  // detections since start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detected <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      detected <= 1'b0;
    end else if (acq_trk_detect.valid) begin
      detected <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // no output of an earlier operation
  // a valid lag of input cycle c leaves in cycle c + D + 8, with D = (span_len - 3 + align) / 3,
  // and its first sample came after the start cycle
  a_no_earlier_lag :
  assert property (acq_unit_stream.valid |-> 3 * (AGE_W + 2)'(operation_age) >= (AGE_W + 2)'(
      span_len
  ) + (AGE_W + 2)'(align) + (AGE_W + 2)'(3 * (OUTPUT_STAGES + 1) - 3));

  a_no_earlier_return :
  assert property (returned |-> lag_sent);

  // output stream
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    a_tap_range :
    assert property (acq_unit_stream.valid |-> acq_unit_stream.lane[k].tap < sym_taps);
    a_sym_start_tap :
    assert property (acq_unit_stream.lane[k].sym_start |-> acq_unit_stream.lane[k].tap <= tap_t'(1));
    a_sym_start_skip_tap :
    assert property (stream_next.lane[k].sym_start
                     |-> stream_next.lane[k].tap == tap_t'(skip_s3[k]));
    a_skip_use_lag :
    assert property (skip_s3[k] && stream_next.valid |-> stream_next.lane[k].use_lag);
    a_skip_after_start :
    assert property (skip_s3[k] && stream_next.valid |-> lane_seen[k]);
    a_sts_valid :
    assert property (acq_unit_stream.lane[k].sts |-> acq_unit_stream.valid);
    a_sts_first :
    assert property (acq_unit_stream.lane[k].sts_first |-> acq_unit_stream.lane[k].sts);
    a_eps_fits :
    assert property (measured_s6 |-> eps_fits[k]);
    a_eps_measured :
    assert property (
      acq_unit_stream.lane[k].eps != '0
      |-> acq_unit_stream.valid && !acq_unit_stream.hold && !acq_unit_stream.framed);
  end

  a_idle_quiet :
  assert property (!active |-> !acq_unit_stream.valid);
  a_one_skip :
  assert property (stream_next.valid |-> $onehot0(skip_s3));
  a_flush_quiet :
  assert property ($past(
      ctl_rx_cmd.start || ctl_rx_cmd.abort
  ) |-> !acq_unit_stream.valid && !acq_trk_detect.valid);

  // taps advance by the use_lag of the lane before and the skip of the lane itself
  for (genvar k = 1; k < LANES; k++) begin : g_step
    a_tap_step :
    assert property (stream_next.valid && !stream_next.lane[k].sym_start && lane_seen[k]
                     |-> stream_next.lane[k].tap == tap_step(
        stream_next.lane[k-1].tap, 2'(stream_next.lane[k-1].use_lag) + 2'(skip_s3[k]), sym_taps
    ));
  end

  // coefficients
  a_coef_ternary :
  assert property (active |-> (coef_plus & coef_minus) == '0);
  a_coef_above_length :
  assert property (active |-> ((coef_plus | coef_minus) >> (flag_slot + 1'b1)) == '0);

  // detection
  a_detect_once :
  assert property (acq_trk_detect.valid |-> !detected);
  a_detect_active :
  assert property (acq_trk_detect.valid |-> active);
  a_detect_armed :
  assert property (acq_trk_detect.valid |-> $past(arm_valid));
  a_arm_after_fill :
  assert property (arm_valid |-> fill_done);

  // sequence blocks
  a_take_code :
  assert property (acq_sts_take |-> staged_valid && staged_block == block);
  a_take_blocks :
  assert property (acq_sts_take |-> block < blocks);
  a_sts_lanes :
  assert property (sts_lanes <= COUNT_W'(blocks) * (COUNT_W'(sym_taps) + 1'b1));

  // peak scan
  a_scan_length :
  assert property (scanning |-> scan_left != '0 && scan_left <= sym_taps);
  a_dwell_candidate :
  assert property (dwelling |-> best_valid);
  a_look_range :
  assert property (scanning && look_valid |-> look_tap < sym_taps);
  a_look_prev :
  assert property (
    scanning && look_valid |-> look_prev == (look_tap == '0 ? sym_taps - 1'b1 : look_tap - 1'b1));
  a_look_next :
  assert property (
    scanning && look_valid |-> look_next == (look_tap == sym_taps - 1'b1 ? '0 : look_tap + 1'b1));

  // listen window phase
  a_phase_range :
  assert property (phase_ready |-> phase_ns < period);

  c_detect :
  cover property (acq_trk_detect.valid);
  c_confirm_wrap_up :
  cover property (scan_confirm && look_tap == sym_taps - 1'b1 && win_tap == '0);
  c_confirm_wrap_down :
  cover property (scan_confirm && look_tap == '0 && win_tap == sym_taps - 1'b1);
  c_scan_no_candidate :
  cover property (scanning ##1 !scanning && !best_valid);
  c_hold_in_stream :
  cover property (acq_unit_stream.valid && acq_unit_stream.hold);

endmodule

bind itc_acq itc_acq_chk u_acq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_rx_cmd     (ctl_rx_cmd),
    .active         (active),
    .acq_unit_stream(acq_unit_stream),
    .acq_trk_detect (acq_trk_detect),
    .stream_next    (stream_next),
    .skip_s3        (skip_s3),
    .sym_seen       (sym_seen),
    .sym_taps       (sym_taps),
    .flag_slot      (flag_slot),
    .span_len       (span_len),
    .align          (align),
    .coef_plus      (coef_plus),
    .coef_minus     (coef_minus),
    .arm_valid      (arm_valid),
    .fill_done      (u_stat.fill_done),
    .scanning       (u_tl.state == u_tl.ST_SCAN),
    .dwelling       (u_tl.state == u_tl.ST_DWELL),
    .best_valid     (u_tl.best_valid),
    .scan_left      (u_tl.scan_left),
    .look_valid     (u_tl.hit_look_valid),
    .look_tap       (u_tl.hit_look_tap),
    .look_prev      (u_tl.hit_look_prev),
    .look_next      (u_tl.hit_look_next),
    .returned       (u_tl.valid_s1),
    .scan_end       (u_tl.scan_last),
    .confirmed      (u_tl.confirmed),
    .win_tap        (u_tl.win_tap),
    .phase_ready    (u_tl.phase_ready),
    .phase_ns       (u_tl.phase_ns),
    .period         (u_tl.period),
    .acq_sts_take   (acq_sts_take),
    .staged_valid   (u_seq.staged_valid),
    .staged_block   (u_seq.staged_block),
    .block          (u_seq.block),
    .blocks         (blocks),
    .eps_scale      (eps_scale),
    .measured_s6    (u_stat.measured_s6),
    .energy_s6      (u_stat.energy_s6),
    .kappa_mean_s6  (u_stat.kappa_mean_s6)
);
