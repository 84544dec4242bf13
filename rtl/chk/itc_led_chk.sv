module itc_led_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // whole structs for readability, only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input led_cfg_t    ctl_led_cfg,
    input cmd_t        ctl_led_cmd,
    input led_rd_req_t ctl_led_rd,
    input led_rd_rsp_t led_ctl_rd,
    input led_result_t led_ctl_result,
    input led_phase_t  led_acq_phase,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [LANES-1:0] led_int_plus,
    input logic [LANES-1:0] led_int_minus,
    input logic [LANES-1:0] led_dump,
    input logic [LANES-1:0] led_reset,
    input logic             rf_listen_on,

    input logic idle,
    input logic sample_hit,
    input logic gen_valid,
    input logic next_ready,
    input logic reset_clear,

    input logic ram_fill_write,
    input logic ram_update_read,
    input logic ram_update_write,
    input logic ram_search_read,
    input logic ram_readout,
    input logic memory_valid,

    input logic start_accept,
    input logic fire,
    input logic [LANE_W-1:0] start_lane,
    input logic de_valid,
    input logic ade_done
);

  localparam int unsigned READ_LATENCY = 3;
  localparam int unsigned CAPTURE_STAGES = 3;
  localparam int unsigned OPERATION_W = 8;
  localparam int unsigned CAPTURE_NS = 3;
  // the output cycle holding T0 comes five cycles after the fire
  localparam int FIRE_TO_START = 5;
  localparam int CYCLE_NS = LANES;
  localparam int END_CYCLES = 64;
  localparam int SHORT_POSITIONS = 64;

  logic active;
  logic released;
  logic [LANES-1:0] strobes;
  logic gap_minus_ok;
  logic gap_plus_ok;

  // every accepted start and every abort opens a new operation, and each de sample carries the
  // operation of its pair through the capture stages
  logic [OPERATION_W-1:0] operation;
  logic [OPERATION_W-1:0] fired_operation;
  logic [OPERATION_W-1:0] capture_operation[CAPTURE_STAGES];

  // result timing
  int sweep_cycle;
  int sweep_end_ns;
  logic sweep_short;
  int result_ns;
  int result_limit_ns;
  logic [1:0] done_history;

  // result report and hand-off flag of the cycle before
  logic report_kept;
  logic handoff_before;

  // checks run from the first edge after reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else begin
      released <= 1'b1;
    end
  end

  // rst_n gates the checks as well, because a synchronized reset that is already low at time 0
  // never falls, so the flop keeps its random start value until the first edge
  assign active = rst_n && released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation       <= '0;
      fired_operation <= '1;
    end else begin
      if (start_accept || ctl_led_cmd.abort) begin
        operation <= operation + 1'b1;
      end
      if (fire) begin
        fired_operation <= operation;
      end
    end
  end

  always_ff @(posedge clk) begin
    capture_operation[0] <= operation;
    for (int stage = 1; stage < CAPTURE_STAGES; stage++) begin
      capture_operation[stage] <= capture_operation[stage-1];
    end
  end

  // sweep end in nanoseconds from lane 0 of the cycle holding T0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cycle  <= 0;
      sweep_end_ns <= 0;
      sweep_short  <= 1'b0;
    end else if (fire) begin
      sweep_cycle <= 1;
      sweep_end_ns <= 2 * int'(ctl_led_cfg.pg) * (int'(ctl_led_cfg.last_index) + 1)
                      * int'(ctl_led_cfg.ts_ns) + int'(start_lane);
      sweep_short <= int'(ctl_led_cfg.last_index) < SHORT_POSITIONS;
    end else begin
      sweep_cycle <= sweep_cycle + 1;
    end
  end

  assign result_ns = CYCLE_NS * (sweep_cycle - FIRE_TO_START);
  assign result_limit_ns = sweep_end_ns + CYCLE_NS * END_CYCLES;

  // the result follows the search by two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_history <= '0;
    end else begin
      done_history <= {done_history[0], ade_done};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_before <= 1'b0;
    end else begin
      handoff_before <= ctl_led_cfg.handoff;
    end
  end

  assign strobes = led_int_plus | led_int_minus | led_dump | led_reset;

  assign gap_minus_ok = int'(ctl_led_cfg.ts_ns) - int'(ctl_led_cfg.tw_ns)
                        - 2 * int'(ctl_led_cfg.tstep_ns)
                        >= int'(ctl_led_cfg.de_delay_ns) + int'(ctl_led_cfg.reset_ns) + CAPTURE_NS;
  assign gap_plus_ok = int'(ctl_led_cfg.ts_ns) + int'(ctl_led_cfg.tstep_ns)
                       - int'(ctl_led_cfg.tw_ns) >= int'(ctl_led_cfg.dump_ns);

  // control unit contract
  start_when_idle :
  assert property (@(posedge clk) disable iff (!active) ctl_led_cmd.start |-> idle);

  start_config_valid :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_cmd.start |-> gap_minus_ok && gap_plus_ok
                   && ctl_led_cfg.tstep_ns != '0 && LED_TS_W'(ctl_led_cfg.tstep_ns) < ctl_led_cfg.ts_ns
                   && ctl_led_cfg.pg != '0);

  // strobes never share a nanosecond
  strobes_disjoint :
  assert property (@(posedge clk) disable iff (!active)
                   (led_int_plus & led_int_minus) == '0 && (led_int_plus & led_dump) == '0
                   && (led_int_plus & led_reset) == '0 && (led_int_minus & led_dump) == '0
                   && (led_int_minus & led_reset) == '0 && (led_dump & led_reset) == '0);

  strobes_inside_enable :
  assert property (@(posedge clk) disable iff (!active) strobes != '0 |-> rf_listen_on);

  abort_quiet :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_cmd.abort |=> strobes == '0 && !rf_listen_on);

  // nothing of an earlier sweep leaves the unit or reaches the ade memory
  strobes_current :
  assert property (@(posedge clk) disable iff (!active) strobes != '0 |-> fired_operation == operation);

  de_current :
  assert property (@(posedge clk) disable iff (!active)
                   de_valid |-> capture_operation[CAPTURE_STAGES-1] == operation);

  result_current :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid || ade_done |-> fired_operation == operation);

  // sequencer invariants
  next_pair_ready :
  assert property (@(posedge clk) disable iff (!active) sample_hit && gen_valid |-> next_ready);

  reset_done_before_sample :
  assert property (@(posedge clk) disable iff (!active) sample_hit |-> reset_clear);

  // the result waits for the sweep end, and only the search holds it longer
  result_after_sweep :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid |-> result_ns >= sweep_end_ns);

  result_not_held :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid && !done_history[1] |-> result_ns - CYCLE_NS < sweep_end_ns);

  result_near_sweep_end :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid && sweep_short |-> result_ns <= result_limit_ns);

  // the result takes effect at the end of its report cycle, unless an abort arrives in that cycle
  assign report_kept = led_ctl_result.valid && !ctl_led_cmd.abort;

  result_cancelled :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid && ctl_led_cmd.abort |=> !memory_valid && !led_acq_phase.valid);

  result_taken :
  assert property (@(posedge clk) disable iff (!active)
                   report_kept |=> memory_valid && led_acq_phase.valid == handoff_before);

  memory_only_from_result :
  assert property (@(posedge clk) disable iff (!active)
                   !memory_valid && !report_kept |=> !memory_valid);

  handoff_only_from_result :
  assert property (@(posedge clk) disable iff (!active)
                   !led_acq_phase.valid && !(report_kept && ctl_led_cfg.handoff) |=> !led_acq_phase.valid);

  result_pulse :
  assert property (@(posedge clk) disable iff (!active) led_ctl_result.valid |=> !led_ctl_result.valid);

  late_pulse :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.late |-> !led_ctl_result.valid && !rf_listen_on ##1 !led_ctl_result.late);

  // position count from the control unit
  start_positions :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_cmd.start |-> int'(ctl_led_cfg.last_phase)
                   == int'(ctl_led_cfg.last_index) * int'(ctl_led_cfg.tstep_ns)
                   && ctl_led_cfg.last_phase < ctl_led_cfg.ts_ns
                   && int'(ctl_led_cfg.last_phase) + int'(ctl_led_cfg.tstep_ns)
                   >= int'(ctl_led_cfg.ts_ns));

  // readout handshake
  read_answered :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_rd.req |-> ##READ_LATENCY led_ctl_rd.valid);

  read_requested :
  assert property (@(posedge clk) disable iff (!active) led_ctl_rd.valid |-> $past(
      ctl_led_rd.req, READ_LATENCY
  ));

  read_refused_when_busy :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_rd.req && !idle |-> ##READ_LATENCY led_ctl_rd.err);

  read_refused_unless_valid :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_rd.req && !memory_valid |-> ##READ_LATENCY led_ctl_rd.err);

  read_answered_when_valid :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_rd.req && idle && memory_valid |-> ##READ_LATENCY !led_ctl_rd.err);

  read_error_zero :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_rd.err |-> led_ctl_rd.valid && led_ctl_rd.data == '0);

  // one ade ram user per cycle
  ram_single_user :
  assert property (@(posedge clk) disable iff (!active) $onehot0(
      {ram_fill_write, ram_update_read, ram_update_write, ram_search_read, ram_readout}
  ));

endmodule

bind itc_led itc_led_chk u_led_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_led_cfg     (ctl_led_cfg),
    .ctl_led_cmd     (ctl_led_cmd),
    .ctl_led_rd      (ctl_led_rd),
    .led_ctl_rd      (led_ctl_rd),
    .led_ctl_result  (led_ctl_result),
    .led_acq_phase   (led_acq_phase),
    .led_int_plus    (led_int_plus),
    .led_int_minus   (led_int_minus),
    .led_dump        (led_dump),
    .led_reset       (led_reset),
    .rf_listen_on    (rf_listen_on),
    .idle            (state == STATE_IDLE),
    .sample_hit      (sample_hit),
    .gen_valid       (gen_valid),
    .next_ready      (next_ready),
    .reset_clear     (reset_left == '0),
    .ram_fill_write  (u_ade.fill_write),
    .ram_update_read (u_ade.update_read),
    .ram_update_write(u_ade.update_write),
    .ram_search_read (u_ade.search_read),
    .ram_readout     (u_ade.readout_s1 && !u_ade.error_s1),
    .memory_valid    (u_ade.memory_valid),
    .start_accept    (start_accept),
    .fire            (fire),
    .start_lane      (start_lane),
    .de_valid        (capture_valid[CAPTURE_DELAY-1]),
    .ade_done        (u_ade.done)
);
