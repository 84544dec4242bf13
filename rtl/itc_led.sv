module itc_led
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     led_de,
    input tb_t      tb_time,
    input tb_t      ctl_unit_tb,
    input led_cfg_t ctl_led_cfg,
    input cmd_t     ctl_led_cmd,

    input  led_rd_req_t ctl_led_rd,
    output led_rd_rsp_t led_ctl_rd,

    output logic [LANES-1:0] led_int_plus,
    output logic [LANES-1:0] led_int_minus,
    output logic [LANES-1:0] led_dump,
    output logic [LANES-1:0] led_reset,
    output logic             rf_listen_on,

    output led_phase_t  led_acq_phase,
    output led_result_t led_ctl_result
);

  localparam int unsigned NS_W = 28;
  localparam int unsigned DIFF_W = NS_W + 1;
  localparam int unsigned LEAD_CYCLES = 8;
  localparam int unsigned SPAN_W = LED_TS_W + 2;
  localparam int unsigned PHI_W = LED_TS_W + 1;
  localparam int unsigned FOUND_PHI_W = LED_IDX_W + LED_TSTEP_W;

  // the decision sees the timebase of a cycle two cycles late, so the first
  // window is computed LEAD_CYCLES - 4 cycles after the fire
  localparam int unsigned LEAD_WAIT = LEAD_CYCLES - 6;
  localparam int unsigned LEAD_COUNT_W = $clog2(LEAD_WAIT + 1);

  localparam tb_t LEAD_TIME = tb_t'(LEAD_CYCLES * TB_STEP);
  localparam tb_t START_WINDOW = tb_t'(2 * UNITS_PER_NS);
  localparam tb_t LATE_LIMIT = tb_t'(0) - tb_t'(UNITS_PER_NS);
  localparam int unsigned NS_PER_CYCLE = LANES;
  localparam int unsigned CAPTURE_DELAY = 3;

  typedef enum logic [2:0] {
    STATE_IDLE  = 3'd0,
    STATE_WAIT  = 3'd1,
    STATE_LEAD  = 3'd2,
    STATE_SWEEP = 3'd3,
    STATE_POST  = 3'd4
  } state_e;

  typedef struct packed {
    logic [NS_W-1:0] plus_start;
    logic [NS_W-1:0] plus_end;
    logic [NS_W-1:0] dump_end;
    logic [NS_W-1:0] minus_start;
    logic [NS_W-1:0] minus_end;
    logic [NS_W-1:0] sample;
  } edges_t;

  typedef struct packed {
    logic [LED_IDX_W-1:0] index;
    logic first_pass;
    logic last_pass;
    logic last_pair;
    logic upward;
  } pair_info_t;

  state_e state;
  logic start_accept;
  logic command_abort;
  logic fire;
  logic sweep_end;
  logic ade_done;

  // start decision
  tb_t timebase_s1;
  tb_t target_s1;
  logic valid_s1;
  logic immediate_s1;
  tb_t base_s2;
  tb_t distance_s2;
  logic valid_s2;
  logic immediate_s2;
  logic distance_due;
  logic distance_near;
  logic distance_missed;
  logic start_late;
  logic [LANE_W-1:0] start_lane;
  logic [LEAD_COUNT_W-1:0] lead_count;
  tb_t sweep_start;

  // sweep constants
  logic [SPAN_W-1:0] offset_plus_end;
  logic [SPAN_W-1:0] offset_dump_end;
  logic [SPAN_W-1:0] offset_minus_start;
  logic [SPAN_W-1:0] offset_minus_end;
  logic [SPAN_W-1:0] offset_sample;
  logic [SPAN_W-1:0] step_up;
  logic [SPAN_W-1:0] step_down;
  logic [SPAN_W-1:0] step_turn;
  logic [LED_PG_W-1:0] last_pass_number;

  // pair generator
  logic gen_valid;
  logic [NS_W-1:0] gen_start;
  logic [LED_IDX_W-1:0] gen_index;
  logic [PHI_W-1:0] gen_phase;
  logic [LED_PG_W-1:0] gen_pass;
  logic gen_upward;
  logic next_ready;
  edges_t next_edges;
  pair_info_t next_info;
  logic next_turn;
  logic take;

  // current pair
  logic pair_valid;
  edges_t pair_edges;
  pair_info_t pair_info;
  logic [NS_W-1:0] window;
  logic [LED_PULSE_W-1:0] reset_left;
  logic sample_hit;
  logic last_window;

  // window compare
  logic signed [DIFF_W-1:0] diff_plus_start;
  logic signed [DIFF_W-1:0] diff_plus_end;
  logic signed [DIFF_W-1:0] diff_dump_end;
  logic signed [DIFF_W-1:0] diff_minus_start;
  logic signed [DIFF_W-1:0] diff_minus_end;
  logic signed [DIFF_W-1:0] diff_sample;
  logic [LANES-1:0] mask_plus;
  logic [LANES-1:0] mask_dump;
  logic [LANES-1:0] mask_minus;
  logic [LANES-1:0] mask_reset;

  // de capture
  logic de_sync;
  logic [CAPTURE_DELAY-1:0] capture_valid;
  pair_info_t capture_info[CAPTURE_DELAY];

  // ade results
  logic [LED_IDX_W-1:0] ade_found_index;
  logic [FOUND_PHI_W-1:0] ade_found_phase;
  logic [LED_IDX_W-1:0] ade_max_index;
  logic [LED_ADE_W-1:0] ade_max_value;
  logic analysis_done;

  // result registers
  logic result_valid;
  logic result_late;
  logic [LED_IDX_W-1:0] result_found_index;
  logic [LED_IDX_W-1:0] result_max_index;
  logic [LED_ADE_W-1:0] result_max_value;
  tb_t result_start;
  logic phase_valid;
  tb_t phase_time;
  logic [LED_TS_W-1:0] phase_period;

  // timebase step check
  logic tb_checked;
  logic timebase_step;
  logic sweep_stepped;

  assign command_abort = ctl_led_cmd.abort;
  assign start_accept  = ctl_led_cmd.start && !command_abort && state == STATE_IDLE;

  // stage 1: timebase of the evaluated cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1     <= 1'b0;
      immediate_s1 <= 1'b0;
    end else begin
      valid_s1 <= (start_accept || state == STATE_WAIT) && !command_abort && !fire && !start_late;
      if (start_accept) begin
        immediate_s1 <= ctl_led_cmd.when != WHEN_TIME;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_accept || state == STATE_WAIT) begin
      timebase_s1 <= ctl_unit_tb;
    end
    if (start_accept) begin
      target_s1 <= ctl_led_cmd.time_at - LEAD_TIME;
    end
  end

  // stage 2: distance from the earliest start to the programmed time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2     <= 1'b0;
      immediate_s2 <= 1'b0;
    end else begin
      valid_s2     <= valid_s1 && !command_abort && !fire && !start_late;
      immediate_s2 <= immediate_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      base_s2     <= timebase_s1 + LEAD_TIME;
      distance_s2 <= target_s1 - timebase_s1;
    end
  end

  // stage 3: fire, or give up when the time rounded up to the grid lies before the lead
  assign distance_due = distance_s2[TB_W-1] || distance_s2 == '0;
  assign distance_near = distance_due || distance_s2 <= START_WINDOW;
  assign distance_missed = distance_s2[TB_W-1] && distance_s2 <= LATE_LIMIT;
  assign start_late = state == STATE_WAIT && valid_s2 && !command_abort && !immediate_s2
                      && distance_missed;
  assign fire = state == STATE_WAIT && valid_s2 && !command_abort
                && (immediate_s2 || (distance_near && !distance_missed));

  always_comb begin
    if (immediate_s2 || distance_due) begin
      start_lane = '0;
    end else if (distance_s2 <= tb_t'(UNITS_PER_NS)) begin
      start_lane = LANE_W'(1);
    end else begin
      start_lane = LANE_W'(2);
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      sweep_start <= base_s2 + tb_t'({start_lane, UNIT_SHIFT'(0)});
    end
  end

  // sweep constants, from the configuration held since the start
  always_ff @(posedge clk) begin
    if (start_accept) begin
      offset_plus_end <= SPAN_W'(ctl_led_cfg.tw_ns);
      offset_dump_end <= SPAN_W'(ctl_led_cfg.tw_ns) + SPAN_W'(ctl_led_cfg.dump_ns);
      offset_minus_start <= SPAN_W'(ctl_led_cfg.ts_ns) + SPAN_W'(ctl_led_cfg.tstep_ns);
      offset_minus_end   <= SPAN_W'(ctl_led_cfg.ts_ns) + SPAN_W'(ctl_led_cfg.tstep_ns)
                            + SPAN_W'(ctl_led_cfg.tw_ns);
      step_up <= SPAN_W'({ctl_led_cfg.ts_ns, 1'b0}) + SPAN_W'(ctl_led_cfg.tstep_ns);
      step_down <= SPAN_W'({ctl_led_cfg.ts_ns, 1'b0}) - SPAN_W'(ctl_led_cfg.tstep_ns);
      step_turn <= SPAN_W'({ctl_led_cfg.ts_ns, 1'b0});
      last_pass_number <= ctl_led_cfg.pg - LED_PG_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_WAIT) begin
      offset_sample <= offset_minus_end + SPAN_W'(ctl_led_cfg.de_delay_ns);
    end
  end

  // sweep end
  logic sweep_timed;
  logic [NS_W-1:0] sweep_stop;
  logic sweep_over;

  // window counts on after the strobes, until the result leaves
  assign sweep_timed = state == STATE_SWEEP || state == STATE_POST;

  // the last pair sits at position 0, so the sweep ends two pulse periods after its start
  always_ff @(posedge clk) begin
    if (take && next_turn && next_info.last_pass) begin
      sweep_stop <= gen_start + NS_W'(step_turn) - NS_W'(NS_PER_CYCLE);
    end
  end

  // compared one window early, so sweep_over rises with the first window that starts at or after
  // the end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_over <= 1'b0;
    end else if (!sweep_timed || gen_valid || command_abort) begin
      sweep_over <= 1'b0;
    end else begin
      sweep_over <= window >= sweep_stop;
    end
  end

  // control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= STATE_IDLE;
      lead_count <= '0;
    end else if (command_abort) begin
      state <= STATE_IDLE;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (start_accept) begin
            state <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (fire) begin
            state      <= STATE_LEAD;
            lead_count <= LEAD_COUNT_W'(LEAD_WAIT);
          end else if (start_late) begin
            state <= STATE_IDLE;
          end
        end
        STATE_LEAD: begin
          if (lead_count == '0) begin
            state <= STATE_SWEEP;
          end else begin
            lead_count <= lead_count - LEAD_COUNT_W'(1);
          end
        end
        STATE_SWEEP: begin
          if (last_window) begin
            state <= STATE_POST;
          end
        end
        STATE_POST: begin
          if (analysis_done && sweep_over) begin
            state <= STATE_IDLE;
          end
        end
        default: begin
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  // pair generator, one pair ahead of the current pair
  assign take = (state == STATE_LEAD || state == STATE_SWEEP) && gen_valid && next_ready
                && (!pair_valid || sample_hit) && !command_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid  <= 1'b0;
      gen_start  <= '0;
      gen_index  <= '0;
      gen_phase  <= '0;
      gen_pass   <= '0;
      gen_upward <= 1'b1;
    end else if (fire && !ctl_led_cfg.pg[0]) begin
      gen_valid  <= 1'b1;
      gen_start  <= NS_W'(start_lane);
      gen_index  <= '0;
      gen_phase  <= '0;
      gen_pass   <= '0;
      gen_upward <= 1'b1;
    end else if (fire) begin
      // an odd PG starts downward so that the last pass ends at position 0
      gen_valid  <= 1'b1;
      gen_start  <= NS_W'(start_lane) + NS_W'(ctl_led_cfg.last_phase);
      gen_index  <= ctl_led_cfg.last_index;
      gen_phase  <= PHI_W'(ctl_led_cfg.last_phase);
      gen_pass   <= '0;
      gen_upward <= 1'b0;
    end else if (command_abort) begin
      gen_valid <= 1'b0;
    end else if (take) begin
      if (next_turn) begin
        if (next_info.last_pass) begin
          gen_valid <= 1'b0;
        end else begin
          gen_start  <= gen_start + NS_W'(step_turn);
          gen_pass   <= gen_pass + LED_PG_W'(1);
          gen_upward <= !gen_upward;
        end
      end else if (gen_upward) begin
        gen_start <= gen_start + NS_W'(step_up);
        gen_index <= gen_index + LED_IDX_W'(1);
        gen_phase <= gen_phase + PHI_W'(ctl_led_cfg.tstep_ns);
      end else begin
        gen_start <= gen_start + NS_W'(step_down);
        gen_index <= gen_index - LED_IDX_W'(1);
        gen_phase <= gen_phase - PHI_W'(ctl_led_cfg.tstep_ns);
      end
    end
  end

  // edges of the generator's pair, ready one cycle after it moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ready <= 1'b0;
    end else begin
      next_ready <= gen_valid && !fire && !take && !command_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_valid) begin
      next_edges.plus_start <= gen_start;
      next_edges.plus_end <= gen_start + NS_W'(offset_plus_end);
      next_edges.dump_end <= gen_start + NS_W'(offset_dump_end);
      next_edges.minus_start <= gen_start + NS_W'(offset_minus_start);
      next_edges.minus_end <= gen_start + NS_W'(offset_minus_end);
      next_edges.sample <= gen_start + NS_W'(offset_sample);
      next_info.index <= gen_index;
      next_info.first_pass <= gen_pass == '0;
      next_info.last_pass <= gen_pass == last_pass_number;
      next_info.upward <= gen_upward;
      next_info.last_pair    <= gen_pass == last_pass_number
                                && (gen_upward ? gen_phase + PHI_W'(ctl_led_cfg.tstep_ns)
                                                 >= PHI_W'(ctl_led_cfg.ts_ns)
                                               : gen_index == '0);
      next_turn              <= gen_upward ? gen_phase + PHI_W'(ctl_led_cfg.tstep_ns)
                                             >= PHI_W'(ctl_led_cfg.ts_ns)
                                           : gen_index == '0;
    end
  end

  // current pair: int_plus, dump, int_minus and the de sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else if (fire || command_abort) begin
      pair_valid <= 1'b0;
    end else if (take) begin
      pair_valid <= 1'b1;
    end else if (sample_hit) begin
      pair_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pair_edges <= next_edges;
      pair_info  <= next_info;
    end
  end

  // nanosecond of lane 0 in the window being computed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window <= '0;
    end else if (!sweep_timed) begin
      window <= '0;
    end else begin
      window <= window + NS_W'(NS_PER_CYCLE);
    end
  end

  assign diff_plus_start = DIFF_W'(pair_edges.plus_start) - DIFF_W'(window);
  assign diff_plus_end = DIFF_W'(pair_edges.plus_end) - DIFF_W'(window);
  assign diff_dump_end = DIFF_W'(pair_edges.dump_end) - DIFF_W'(window);
  assign diff_minus_start = DIFF_W'(pair_edges.minus_start) - DIFF_W'(window);
  assign diff_minus_end = DIFF_W'(pair_edges.minus_end) - DIFF_W'(window);
  assign diff_sample = DIFF_W'(pair_edges.sample) - DIFF_W'(window);

  assign sample_hit = state == STATE_SWEEP && pair_valid && diff_sample < $signed(
      DIFF_W'(NS_PER_CYCLE)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      mask_plus[lane] = pair_valid && diff_plus_start <= $signed(DIFF_W'(lane)) &&
          diff_plus_end > $signed(DIFF_W'(lane));
      mask_dump[lane] = pair_valid && diff_plus_end <= $signed(DIFF_W'(lane)) &&
          diff_dump_end > $signed(DIFF_W'(lane));
      mask_minus[lane] = pair_valid && diff_minus_start <= $signed(DIFF_W'(lane)) &&
          diff_minus_end > $signed(DIFF_W'(lane));
      mask_reset[lane] = reset_left > LED_PULSE_W'(lane);
    end
  end

  // reset starts with the cycle after the de capture cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_left <= '0;
    end else if (state != STATE_SWEEP || command_abort) begin
      reset_left <= '0;
    end else if (sample_hit) begin
      reset_left <= ctl_led_cfg.reset_ns;
    end else if (reset_left > LED_PULSE_W'(NS_PER_CYCLE)) begin
      reset_left <= reset_left - LED_PULSE_W'(NS_PER_CYCLE);
    end else begin
      reset_left <= '0;
    end
  end

  assign last_window = state == STATE_SWEEP && !gen_valid && !pair_valid
                       && reset_left <= LED_PULSE_W'(NS_PER_CYCLE);

  // port registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_int_plus  <= '0;
      led_int_minus <= '0;
      led_dump      <= '0;
      led_reset     <= '0;
      rf_listen_on  <= 1'b0;
    end else if (state == STATE_SWEEP && !command_abort) begin
      led_int_plus  <= mask_plus;
      led_int_minus <= mask_minus;
      led_dump      <= mask_dump;
      led_reset     <= mask_reset;
      rf_listen_on  <= 1'b1;
    end else begin
      led_int_plus  <= '0;
      led_int_minus <= '0;
      led_dump      <= '0;
      led_reset     <= '0;
      rf_listen_on  <= 1'b0;
    end
  end

  // de bit: port cycle, then the two synchronizer flops
  itc_sync #(
      .WIDTH(1)
  ) u_de_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (led_de),
      .q    (de_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid <= '0;
    end else if (command_abort) begin
      capture_valid <= '0;
    end else begin
      capture_valid <= {capture_valid[CAPTURE_DELAY-2:0], sample_hit};
    end
  end

  always_ff @(posedge clk) begin
    if (sample_hit) begin
      capture_info[0] <= pair_info;
    end
    for (int stage = 1; stage < CAPTURE_DELAY; stage++) begin
      if (capture_valid[stage-1]) begin
        capture_info[stage] <= capture_info[stage-1];
      end
    end
  end

  // the result takes effect at the end of its report cycle, and an abort in that
  // cycle cancels it because the control unit has already ended the listen
  logic result_commit;

  assign result_commit = result_valid && !command_abort;

  // ade memory, maximum, searchback and readout
  itc_led_ade u_ade (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_fire   (fire),
      .sweep_abort  (command_abort && state != STATE_IDLE),
      .sweep_busy   (state != STATE_IDLE),
      .sweep_commit (result_commit),
      .tstep_ns     (ctl_led_cfg.tstep_ns),
      .last_index   (ctl_led_cfg.last_index),
      .sb_window    (ctl_led_cfg.sb_window),
      .de_valid     (capture_valid[CAPTURE_DELAY-1]),
      .de_bit       (de_sync),
      .de_index     (capture_info[CAPTURE_DELAY-1].index),
      .de_first_pass(capture_info[CAPTURE_DELAY-1].first_pass),
      .de_last_pass (capture_info[CAPTURE_DELAY-1].last_pass),
      .de_last_pair (capture_info[CAPTURE_DELAY-1].last_pair),
      .de_upward    (capture_info[CAPTURE_DELAY-1].upward),
      .ctl_led_rd   (ctl_led_rd),
      .led_ctl_rd   (led_ctl_rd),
      .done         (ade_done),
      .found_index  (ade_found_index),
      .found_phase  (ade_found_phase),
      .max_index    (ade_max_index),
      .max_value    (ade_max_value)
  );

  // the search can finish while the last reset pulse is still running
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      analysis_done <= 1'b0;
    end else if (fire || command_abort) begin
      analysis_done <= 1'b0;
    end else if (ade_done) begin
      analysis_done <= 1'b1;
    end
  end

  assign sweep_end = state == STATE_POST && analysis_done && sweep_over && !command_abort;

  // the found phase is a time on the timebase, so a step with or without tb_sync drops it, and a
  // step from the start cycle on leaves the sweep's own phase on the old timebase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_checked <= 1'b0;
    end else begin
      tb_checked <= 1'b1;
    end
  end

  assign timebase_step = tb_checked && tb_time != ctl_unit_tb + tb_t'(TB_STEP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_stepped <= 1'b0;
    end else if (start_accept) begin
      sweep_stepped <= timebase_step;
    end else if (timebase_step && state != STATE_IDLE) begin
      sweep_stepped <= 1'b1;
    end
  end

  // result and hand-off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_late  <= 1'b0;
      phase_valid  <= 1'b0;
    end else begin
      result_valid <= sweep_end;
      result_late  <= start_late;
      if (start_accept || timebase_step) begin
        phase_valid <= 1'b0;
      end else if (result_commit) begin
        phase_valid <= ctl_led_cfg.handoff && !sweep_stepped;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_end) begin
      result_found_index <= ade_found_index;
      result_max_index   <= ade_max_index;
      result_max_value   <= ade_max_value;
      result_start       <= sweep_start;
      phase_time         <= sweep_start + tb_t'({ade_found_phase, UNIT_SHIFT'(0)});
      phase_period       <= ctl_led_cfg.ts_ns;
    end
  end

  assign led_ctl_result.valid       = result_valid;
  assign led_ctl_result.late        = result_late;
  assign led_ctl_result.found_index = result_found_index;
  assign led_ctl_result.max_index   = result_max_index;
  assign led_ctl_result.max_value   = result_max_value;
  assign led_ctl_result.sweep_start = result_start;

  assign led_acq_phase.valid        = phase_valid;
  assign led_acq_phase.phase_time   = phase_time;
  assign led_acq_phase.period_ns    = phase_period;

endmodule
