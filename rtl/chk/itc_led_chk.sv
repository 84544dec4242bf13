module itc_led_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tb_t tb_time,
    input tb_t ctl_unit_tb,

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
  localparam int unsigned FIRE_TO_START = 5;
  localparam int unsigned CYCLE_NS = LANES;
  localparam int unsigned END_CYCLES = 64;
  localparam int unsigned SHORT_POSITIONS = 64;
  localparam int unsigned SEARCH_CYCLES = 9;
  localparam int unsigned WORD_POSITIONS = 8;
  localparam int unsigned DE_DELAY_MIN = 5;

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
  int result_bound_ns;
  logic result_pending;
  logic [1:0] done_history;

  // result report and hand-off flag of the cycle before
  logic report_kept;
  logic handoff_due;
  logic handoff_before;

  // timebase steps, and a step since the last accepted start
  logic step;
  logic stepped;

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

  // sweep end and latest result in nanoseconds from lane 0 of the cycle holding T0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cycle     <= 0;
      sweep_end_ns    <= 0;
      sweep_short     <= 1'b0;
      result_bound_ns <= 0;
    end else if (fire) begin
      sweep_cycle <= 1;
      sweep_end_ns <= 2 * int'(ctl_led_cfg.pg) * (int'(ctl_led_cfg.last_index) + 1)
                      * int'(ctl_led_cfg.ts_ns) + int'(start_lane);
      sweep_short <= int'(ctl_led_cfg.last_index) < int'(SHORT_POSITIONS);
      result_bound_ns <= 2 * int'(ctl_led_cfg.pg) * (int'(ctl_led_cfg.last_index) + 1)
                         * int'(ctl_led_cfg.ts_ns) + int'(start_lane) + int'(CYCLE_NS) - 1
                         + int'(CYCLE_NS) * (int'(SEARCH_CYCLES)
                         + int'(ctl_led_cfg.last_index) / int'(WORD_POSITIONS));
    end else begin
      sweep_cycle <= sweep_cycle + 1;
    end
  end

  assign result_ns = int'(CYCLE_NS) * (sweep_cycle - int'(FIRE_TO_START));
  assign result_limit_ns = sweep_end_ns + int'(CYCLE_NS * END_CYCLES);

  // a fired sweep owes a result until it reports or is aborted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_pending <= 1'b0;
    end else if (fire) begin
      result_pending <= 1'b1;
    end else if (led_ctl_result.valid || ctl_led_cmd.abort) begin
      result_pending <= 1'b0;
    end
  end

  // the result follows the search by two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_history <= '0;
    end else begin
      done_history <= {done_history[0], ade_done};
    end
  end

  assign step = released && tb_time != ctl_unit_tb + tb_t'(TB_STEP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepped <= 1'b0;
    end else if (start_accept) begin
      stepped <= step;
    end else if (step) begin
      stepped <= 1'b1;
    end
  end

  assign handoff_due = ctl_led_cfg.handoff && !stepped && !step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_before <= 1'b0;
    end else begin
      handoff_before <= handoff_due;
    end
  end

  assign strobes = led_int_plus | led_int_minus | led_dump | led_reset;

  assign gap_minus_ok = int'(ctl_led_cfg.ts_ns) - int'(ctl_led_cfg.tw_ns)
                        - 2 * int'(ctl_led_cfg.tstep_ns)
                        >= int'(ctl_led_cfg.de_delay_ns) + int'(ctl_led_cfg.reset_ns) + CAPTURE_NS;
  assign gap_plus_ok = int'(ctl_led_cfg.ts_ns) + int'(ctl_led_cfg.tstep_ns)
                       - int'(ctl_led_cfg.tw_ns) >= int'(ctl_led_cfg.dump_ns);

  // control unit contract
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_cmd.start |-> idle && !led_ctl_result.valid);

  a_start_config_valid :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_cmd.start |-> gap_minus_ok && gap_plus_ok
                   && ctl_led_cfg.tstep_ns != '0 && LED_TS_W'(ctl_led_cfg.tstep_ns) < ctl_led_cfg.ts_ns
                   && ctl_led_cfg.pg != '0 && int'(ctl_led_cfg.de_delay_ns) >= int'(DE_DELAY_MIN));

  // strobes never share a nanosecond
  a_strobes_disjoint :
  assert property (@(posedge clk) disable iff (!active)
                   (led_int_plus & led_int_minus) == '0 && (led_int_plus & led_dump) == '0
                   && (led_int_plus & led_reset) == '0 && (led_int_minus & led_dump) == '0
                   && (led_int_minus & led_reset) == '0 && (led_dump & led_reset) == '0);

  a_strobes_inside_enable :
  assert property (@(posedge clk) disable iff (!active) strobes != '0 |-> rf_listen_on);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_cmd.abort |=> strobes == '0 && !rf_listen_on);

  // nothing of an earlier sweep leaves the unit or reaches the ade memory
  a_strobes_current :
  assert property (@(posedge clk) disable iff (!active) strobes != '0 |-> fired_operation == operation);

  a_de_current :
  assert property (@(posedge clk) disable iff (!active)
                   de_valid |-> capture_operation[CAPTURE_STAGES-1] == operation);

  a_result_current :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid || ade_done |-> fired_operation == operation);

  // sequencer invariants
  a_next_pair_ready :
  assert property (@(posedge clk) disable iff (!active) sample_hit && gen_valid |-> next_ready);

  a_reset_done_before_sample :
  assert property (@(posedge clk) disable iff (!active) sample_hit |-> reset_clear);

  // the result waits for the sweep end, and only the search holds it longer
  a_result_after_sweep :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid |-> result_ns >= sweep_end_ns);

  a_result_not_held :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid && !done_history[1] |-> result_ns - int'(CYCLE_NS) < sweep_end_ns);

  a_result_near_sweep_end :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid && sweep_short |-> result_ns <= result_limit_ns);

  // the bound holds in the result cycle and catches a result that never comes
  a_result_within_bound :
  assert property (@(posedge clk) disable iff (!active) result_pending |-> result_ns <= result_bound_ns);

  // the result takes effect at the end of its report cycle, unless an abort arrives in that cycle
  assign report_kept = led_ctl_result.valid && !ctl_led_cmd.abort;

  a_result_cancelled :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.valid && ctl_led_cmd.abort |=> !memory_valid && !led_acq_phase.valid);

  a_result_taken :
  assert property (@(posedge clk) disable iff (!active)
                   report_kept |=> memory_valid && led_acq_phase.valid == handoff_before);

  a_memory_only_from_result :
  assert property (@(posedge clk) disable iff (!active)
                   !memory_valid && !report_kept |=> !memory_valid);

  a_handoff_only_from_result :
  assert property (@(posedge clk) disable iff (!active)
                   !led_acq_phase.valid && !(report_kept && handoff_due) |=> !led_acq_phase.valid);

  a_handoff_not_after_step :
  assert property (@(posedge clk) disable iff (!active)
                   report_kept && (stepped || step) |=> !led_acq_phase.valid);

  // the memory flag falls only at the fire, and the hand-off only at a start or a timebase step
  a_memory_cleared_at_fire :
  assert property (@(posedge clk) disable iff (!active) fire |=> !memory_valid);

  a_memory_held :
  assert property (@(posedge clk) disable iff (!active) memory_valid && !fire |=> memory_valid);

  a_handoff_cleared_at_start :
  assert property (@(posedge clk) disable iff (!active) start_accept |=> !led_acq_phase.valid);

  a_handoff_cleared_at_step :
  assert property (@(posedge clk) disable iff (!active) step |=> !led_acq_phase.valid);

  a_handoff_held :
  assert property (@(posedge clk) disable iff (!active)
                   led_acq_phase.valid && !start_accept && !step |=> led_acq_phase.valid);

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!active) led_ctl_result.valid |=> !led_ctl_result.valid);

  a_late_pulse :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_result.late |-> !led_ctl_result.valid && !rf_listen_on ##1 !led_ctl_result.late);

  // position count from the control unit
  a_start_positions :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_cmd.start |-> int'(ctl_led_cfg.last_phase)
                   == int'(ctl_led_cfg.last_index) * int'(ctl_led_cfg.tstep_ns)
                   && ctl_led_cfg.last_phase < ctl_led_cfg.ts_ns
                   && int'(ctl_led_cfg.last_phase) + int'(ctl_led_cfg.tstep_ns)
                   >= int'(ctl_led_cfg.ts_ns));

  // readout handshake
  a_read_answered :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_rd.req |-> ##READ_LATENCY led_ctl_rd.valid);

  a_read_requested :
  assert property (@(posedge clk) disable iff (!active) led_ctl_rd.valid |-> $past(
      ctl_led_rd.req, READ_LATENCY
  ));

  a_read_refused_when_busy :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_rd.req && !idle |-> ##READ_LATENCY led_ctl_rd.err);

  a_read_refused_unless_valid :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_rd.req && !memory_valid |-> ##READ_LATENCY led_ctl_rd.err);

  a_read_answered_when_valid :
  assert property (@(posedge clk) disable iff (!active)
                   ctl_led_rd.req && idle && memory_valid |-> ##READ_LATENCY !led_ctl_rd.err);

  a_read_error_zero :
  assert property (@(posedge clk) disable iff (!active)
                   led_ctl_rd.err |-> led_ctl_rd.valid && led_ctl_rd.data == '0);

  // one ade ram user per cycle
  a_ram_single_user :
  assert property (@(posedge clk) disable iff (!active) $onehot0(
      {ram_fill_write, ram_update_read, ram_update_write, ram_search_read, ram_readout}
  ));

endmodule

bind itc_led itc_led_chk u_led_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tb_time         (tb_time),
    .ctl_unit_tb     (ctl_unit_tb),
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
