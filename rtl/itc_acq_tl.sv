module itc_acq_tl
  import itc_pkg::*;
#(
    parameter int unsigned SYM_UNITS_W = 16
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic                             abort,
    // verilator lint_off UNUSEDSIGNAL
    // only the fields the decision needs are read
    input  acq_cfg_t                         acq_cfg,
    input  cir_tl_stream_t                   cir_acq_tl,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [SYM_UNITS_W-1:0] sym_units,
    input  tap_t                             sym_taps,
    input  logic                             arm_valid,
    input  tb_t                              arm_time,
    input  logic                             lag_sent,
    input  led_phase_t                       led_acq_phase,
    output acq_detect_t                      acq_trk_detect
);

  localparam int unsigned LAMBDA_W = $bits(acq_cfg.lambda);
  localparam int unsigned LAMBDA_FRAC = 4;
  localparam int unsigned THR_W = TL_W + LAMBDA_W;
  localparam int unsigned DWELL_W = $bits(acq_cfg.dwell);
  localparam int unsigned PERIOD_W = LED_TS_W;
  localparam int unsigned PHASE_W = PERIOD_W + UNIT_SHIFT;
  localparam int unsigned DIVIDEND_W = TB_W - UNIT_SHIFT;
  localparam int unsigned STEPS_PER_CYCLE = 2;
  localparam int unsigned PHASE_CYCLES = DIVIDEND_W / STEPS_PER_CYCLE;
  localparam int unsigned PHASE_COUNT_W = $clog2(PHASE_CYCLES + 1);
  localparam tb_t LANE_UNITS = tb_t'(UNITS_PER_NS);
  localparam tb_t CYCLE_UNITS = tb_t'(TB_STEP);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SEARCH = 3'd1,
    ST_SCAN   = 3'd2,
    ST_DWELL  = 3'd3,
    ST_DONE   = 3'd4
  } state_e;

  typedef logic signed [TB_W-1:0] stime_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic signed [TL_W-1:0] ef_t;

  localparam stime_t LANE_STEP = stime_t'(UNITS_PER_NS);

  state_e                                 state;
  logic                                   flush;

  logic                                   valid_s1;
  tb_t                                    tag_s1;
  tb_t                                    tag_ahead_s1;
  ef_t     [        LANES-1:0]            ef_s1;
  tap_t    [        LANES-1:0]            tap_s1;
  logic    [        LANES-1:0][THR_W-1:0] thr_s1;
  logic    [        LANES-1:0][LANES-1:0] beats;
  logic    [        LANES-1:0][LANES-1:0] beats_s1;

  logic    [        LANES-1:0]            hit;
  logic    [        LANES-1:0]            armed;
  logic    [        LANES-1:0]            in_window;
  logic    [        LANES-1:0]            in_triple;
  logic    [        LANES-1:0]            closing;
  logic    [        LANES-1:0]            qualifies;
  stime_t                                 arm_delta;
  stime_t                                 dwell_delta;
  tb_t     [        LANES-1:0]            lane_time;

  tb_t                                    cand_centre;
  logic    [      DWELL_W-1:0]            dwell_count;
  logic                                   triple_hit;
  logic                                   triple_any;
  logic                                   dwell_close;
  logic                                   dwell_pass;
  logic                                   dwell_last;

  logic    [       LANE_W-1:0]            first_lane;
  logic    [        LANES-1:0]            scan_mask;
  logic    [        LANES-1:0]            scan_win;
  logic                                   scan_take;
  logic                                   scan_last;
  tap_t                                   scan_left;
  tap_t                                   scan_left_init;
  logic                                   best_valid;
  ef_t                                    best_ef;
  tb_t                                    best_time;
  tap_t                                   best_tap;
  logic                                   best_hit;
  ef_t                                    win_ef;
  tb_t                                    win_time;
  tb_t                                    win_centre;
  tap_t                                   win_tap;
  logic                                   win_hit;
  logic                                   confirmed;
  logic    [      DWELL_W-1:0]            dwell_base;
  logic                                   dwell_last_scan;

  tap_t                                   block_left;
  logic                                   block_roll;
  logic    [        LANES-1:0]            block_mask;
  logic    [        LANES-1:0]            next_mask;
  logic    [        LANES-1:0]            block_win;
  logic    [        LANES-1:0]            next_win;
  logic                                   block_valid;
  ef_t                                    block_ef;
  tap_t                                   block_tap;
  logic                                   block_valid_next;
  ef_t                                    block_ef_next;
  tap_t                                   block_tap_next;
  logic                                   next_valid;
  ef_t                                    next_ef;
  tap_t                                   next_tap;
  logic                                   look_valid;
  tap_t                                   look_tap;
  logic                                   hit_look_valid;
  tap_t                                   hit_look_tap;
  tap_t                                   hit_look_prev;
  tap_t                                   hit_look_next;
  tap_t                                   look_prev;
  tap_t                                   look_next;

  logic                                   win_active;
  logic                                   phase_valid;
  tb_t                                    phase_time;
  period_t                                period;
  logic    [      PHASE_W-1:0]            period_units;
  logic    [      PHASE_W-1:0]            half_width;
  logic                                   have_last;
  tb_t                                    next_tag;
  logic                                   contiguous;
  logic                                   phase_busy;
  logic                                   phase_ready;
  logic    [PHASE_COUNT_W-1:0]            phase_count;
  logic    [   DIVIDEND_W-1:0]            dividend;
  period_t                                remainder;
  logic    [   UNIT_SHIFT-1:0]            phase_frac;
  period_t                                offset_ns;
  period_t                                phase_ns;
  period_t                                phase_cur;
  period_t                                offset_cur;
  period_t                                remainder_next;
  logic    [   DIVIDEND_W-1:0]            dividend_next;
  tb_t                                    phase_start;

  function automatic period_t add_mod(input period_t value, input period_t step,
                                      input period_t modulus);
    logic [PERIOD_W:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    if (sum >= {1'b0, modulus}) sum = sum - {1'b0, modulus};
    return sum[PERIOD_W-1:0];
  endfunction

  assign flush = start | abort;

  // stage 1: threshold product
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= cir_acq_tl.valid && state != ST_IDLE && lag_sent;
    end
  end

  always_ff @(posedge clk) begin
    if (cir_acq_tl.valid) begin
      tag_s1 <= cir_acq_tl.tag;
      tag_ahead_s1 <= cir_acq_tl.tag + tb_t'(sym_units);
      beats_s1 <= beats;
      for (int k = 0; k < LANES; k++) begin
        ef_s1[k]  <= cir_acq_tl.lane[k].ef;
        tap_s1[k] <= cir_acq_tl.lane[k].tap;
        thr_s1[k] <= acq_cfg.lambda * cir_acq_tl.lane[k].ea;
      end
    end
  end

  // lane k beats lane j on e_f, the earlier lane winning a tie
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      beats[k][k] = 1'b1;
      for (int j = k + 1; j < LANES; j++) begin
        beats[k][j] = cir_acq_tl.lane[k].ef >= cir_acq_tl.lane[j].ef;
        beats[j][k] = !beats[k][j];
      end
    end
  end

  // lane tests
  always_comb begin
    arm_delta   = stime_t'(tag_s1 - arm_time);
    dwell_delta = stime_t'(tag_s1 - cand_centre);
    for (int k = 0; k < LANES; k++) begin
      lane_time[k] = tag_s1 + tb_t'(k) * LANE_UNITS;
      hit[k] = valid_s1 && ef_s1[k] > 0 && THR_W'({ef_s1[k], LAMBDA_FRAC'(0)}) >= thr_s1[k];
      // lane k lies 64k after the tag, so compare the tag difference with shifted constants
      armed[k] = arm_valid && arm_delta >= -LANE_STEP * stime_t'(k);
      in_triple[k] = dwell_delta == -LANE_STEP - LANE_STEP * stime_t'(k)
                   || dwell_delta == -LANE_STEP * stime_t'(k)
                   || dwell_delta == LANE_STEP - LANE_STEP * stime_t'(k);
      closing[k] = dwell_delta >= LANE_STEP - LANE_STEP * stime_t'(k);
      qualifies[k] = valid_s1 && armed[k] && in_window[k] && hit[k];
    end
  end

  // listen window phase
  // the found phase is taken while idle, like the configuration, to keep the input off the window
  // path
  always_ff @(posedge clk) begin
    if (state == ST_IDLE) begin
      phase_valid <= led_acq_phase.valid;
      phase_time  <= led_acq_phase.phase_time;
      period      <= led_acq_phase.period_ns;
    end
  end

  assign period_units = {period, UNIT_SHIFT'(0)};
  assign half_width = {acq_cfg.window_ns, UNIT_SHIFT'(0)};
  assign win_active = acq_cfg.window_enable && phase_valid && period != '0;
  assign contiguous = have_last && tag_s1 == next_tag;
  assign phase_cur = add_mod(phase_ns, period_t'(LANES), period);
  assign offset_cur = (valid_s1 && contiguous) ? add_mod(
      offset_ns, period_t'(LANES), period
  ) : offset_ns;
  assign phase_start = tag_s1 - phase_time;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [PHASE_W-1:0] delta;
      delta = {add_mod(phase_cur, period_t'(k), period), phase_frac};
      in_window[k] = !win_active
                || (phase_ready && contiguous
                    && (delta <= half_width
                        || {1'b0, delta} >= {1'b0, period_units} - {1'b0, half_width}));
    end
  end

  // two remainder steps per cycle
  always_comb begin
    logic [PERIOD_W:0] partial;
    remainder_next = remainder;
    dividend_next  = dividend;
    for (int n = 0; n < STEPS_PER_CYCLE; n++) begin
      partial = {remainder_next, dividend_next[DIVIDEND_W-1]};
      if (partial >= {1'b0, period}) partial = partial - {1'b0, period};
      remainder_next = partial[PERIOD_W-1:0];
      dividend_next  = {dividend_next[DIVIDEND_W-2:0], 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last   <= 1'b0;
      next_tag    <= '0;
      phase_busy  <= 1'b0;
      phase_ready <= 1'b0;
      phase_count <= '0;
      dividend    <= '0;
      remainder   <= '0;
      phase_frac  <= '0;
      offset_ns   <= '0;
      phase_ns    <= '0;
    end else if (flush) begin
      have_last   <= 1'b0;
      phase_busy  <= 1'b0;
      phase_ready <= 1'b0;
    end else if (win_active) begin
      if (valid_s1) begin
        have_last <= 1'b1;
        next_tag  <= tag_s1 + CYCLE_UNITS;
      end
      if (valid_s1 && !contiguous) begin
        phase_busy  <= 1'b1;
        phase_ready <= 1'b0;
        phase_count <= PHASE_COUNT_W'(PHASE_CYCLES);
        dividend    <= phase_start[TB_W-1:UNIT_SHIFT];
        phase_frac  <= phase_start[UNIT_SHIFT-1:0];
        remainder   <= '0;
        offset_ns   <= '0;
      end else if (phase_busy) begin
        dividend    <= dividend_next;
        remainder   <= remainder_next;
        phase_count <= phase_count - 1'b1;
        offset_ns   <= offset_cur;
        if (phase_count == PHASE_COUNT_W'(1)) begin
          phase_busy  <= 1'b0;
          phase_ready <= 1'b1;
          phase_ns    <= add_mod(remainder_next, offset_cur, period);
        end
      end else if (phase_ready && valid_s1) begin
        phase_ns <= phase_cur;
      end
    end
  end

  // peak scan
  always_comb begin
    first_lane = '0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (qualifies[k]) first_lane = LANE_W'(k);
    end
    scan_left_init = sym_taps - tap_t'(LANES - 1) + tap_t'(first_lane);
    scan_last = scan_left <= tap_t'(LANES);

    for (int k = 0; k < LANES; k++) begin
      if (state == ST_SCAN) begin
        scan_mask[k] = valid_s1 && in_window[k] && tap_t'(k) < scan_left;
      end else begin
        scan_mask[k] = valid_s1 && in_window[k] && LANE_W'(k) > first_lane;
      end
    end

    for (int k = 0; k < LANES; k++) begin
      scan_win[k] = scan_mask[k] && (&(beats_s1[k] | ~scan_mask));
      if (state == ST_SCAN && best_valid) scan_win[k] = scan_win[k] && ef_s1[k] > best_ef;
    end
    scan_take = |scan_win;

    win_ef = best_ef;
    win_time = best_time;
    win_centre = cand_centre;
    win_tap = best_tap;
    win_hit = best_hit;
    for (int k = 0; k < LANES; k++) begin
      if (scan_win[k]) begin
        win_ef = ef_s1[k];
        win_time = lane_time[k];
        win_centre = tag_ahead_s1 + tb_t'(k) * LANE_UNITS;
        win_tap = tap_s1[k];
        win_hit = hit[k];
      end
    end

    // a scan winner on the look-back tap or next to it counts as the first dwell symbol
    confirmed = hit_look_valid && win_hit
              && (win_tap == hit_look_tap || win_tap == hit_look_prev || win_tap == hit_look_next);
    dwell_base = DWELL_W'(confirmed);
    dwell_last_scan = dwell_base + 1'b1 == acq_cfg.dwell;
  end

  // look-back neighbours
  assign look_prev  = look_tap == '0 ? sym_taps - 1'b1 : look_tap - 1'b1;
  assign look_next  = look_tap == sym_taps - 1'b1 ? '0 : look_tap + 1'b1;

  // block maxima
  assign block_roll = valid_s1 && block_left <= tap_t'(LANES);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      block_mask[k] = valid_s1 && in_window[k] && tap_t'(k) < block_left;
      next_mask[k]  = valid_s1 && in_window[k] && tap_t'(k) >= block_left;
    end
    for (int k = 0; k < LANES; k++) begin
      block_win[k] = block_mask[k] && (&(beats_s1[k] | ~block_mask))
                   && (!block_valid || ef_s1[k] > block_ef);
      next_win[k] = next_mask[k] && (&(beats_s1[k] | ~next_mask));
    end

    block_valid_next = block_valid || |block_mask;
    block_ef_next = block_ef;
    block_tap_next = block_tap;
    next_valid = |next_mask;
    next_ef = '0;
    next_tap = '0;
    for (int k = 0; k < LANES; k++) begin
      if (block_win[k]) begin
        block_ef_next  = ef_s1[k];
        block_tap_next = tap_s1[k];
      end
      if (next_win[k]) begin
        next_ef  = ef_s1[k];
        next_tap = tap_s1[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_left  <= '0;
      block_valid <= 1'b0;
      block_ef    <= '0;
      block_tap   <= '0;
      look_valid  <= 1'b0;
      look_tap    <= '0;
    end else if (flush) begin
      block_left  <= sym_taps;
      block_valid <= 1'b0;
      look_valid  <= 1'b0;
    end else if (block_roll) begin
      block_left  <= block_left + sym_taps - tap_t'(LANES);
      look_valid  <= block_valid_next;
      look_tap    <= block_tap_next;
      block_valid <= next_valid;
      block_ef    <= next_ef;
      block_tap   <= next_tap;
    end else if (valid_s1) begin
      block_left  <= block_left - tap_t'(LANES);
      block_valid <= block_valid_next;
      block_ef    <= block_ef_next;
      block_tap   <= block_tap_next;
    end
  end

  // dwell symbol
  assign triple_any  = |(in_triple & hit);
  assign dwell_close = valid_s1 && |closing;
  assign dwell_pass  = triple_hit || triple_any;
  assign dwell_last  = dwell_count + 1'b1 == acq_cfg.dwell;

  // search, scan, dwell and detection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      scan_left      <= '0;
      best_valid     <= 1'b0;
      best_ef        <= '0;
      best_time      <= '0;
      best_tap       <= '0;
      best_hit       <= 1'b0;
      hit_look_valid <= 1'b0;
      hit_look_tap   <= '0;
      hit_look_prev  <= '0;
      hit_look_next  <= '0;
      cand_centre    <= '0;
      dwell_count    <= '0;
      triple_hit     <= 1'b0;
      acq_trk_detect <= '0;
    end else begin
      acq_trk_detect.valid <= 1'b0;
      if (abort) begin
        state <= ST_IDLE;
      end else if (start) begin
        state <= ST_SEARCH;
      end else begin
        case (state)
          ST_SEARCH: begin
            if (|qualifies) begin
              scan_left      <= scan_left_init;
              best_valid     <= scan_take;
              best_ef        <= win_ef;
              best_time      <= win_time;
              best_tap       <= win_tap;
              best_hit       <= win_hit;
              hit_look_valid <= look_valid;
              hit_look_tap   <= look_tap;
              hit_look_prev  <= look_prev;
              hit_look_next  <= look_next;
              cand_centre    <= win_centre;
              dwell_count    <= '0;
              triple_hit     <= 1'b0;
              state          <= ST_SCAN;
            end
          end

          ST_SCAN: begin
            if (!arm_valid) begin
              state <= ST_SEARCH;
            end else if (valid_s1) begin
              scan_left <= scan_left - tap_t'(LANES);
              if (scan_take) begin
                best_valid  <= 1'b1;
                best_ef     <= win_ef;
                best_time   <= win_time;
                best_tap    <= win_tap;
                best_hit    <= win_hit;
                cand_centre <= win_centre;
              end

              // the first dwell symbol already takes the lanes of the closing scan cycle
              if (scan_last) begin
                dwell_count <= dwell_base;
                if (!best_valid && !scan_take) begin
                  state <= ST_SEARCH;
                end else if (acq_cfg.dwell == '0 || (confirmed && acq_cfg.dwell == DWELL_W'(1))) begin
                  acq_trk_detect.valid     <= 1'b1;
                  acq_trk_detect.peak_time <= win_time;
                  state                    <= ST_DONE;
                end else if (scan_take) begin
                  state <= ST_DWELL;
                end else if (dwell_close && dwell_pass && dwell_last_scan) begin
                  acq_trk_detect.valid     <= 1'b1;
                  acq_trk_detect.peak_time <= cand_centre;
                  state                    <= ST_DONE;
                end else if (dwell_close && dwell_pass) begin
                  cand_centre <= cand_centre + tb_t'(sym_units);
                  dwell_count <= dwell_base + 1'b1;
                  state       <= ST_DWELL;
                end else if (dwell_close) begin
                  state <= ST_SEARCH;
                end else begin
                  triple_hit <= triple_any;
                  state      <= ST_DWELL;
                end
              end
            end
          end

          ST_DWELL: begin
            if (!arm_valid) begin
              state <= ST_SEARCH;
            end else if (dwell_close) begin
              if (dwell_pass) begin
                if (dwell_last) begin
                  acq_trk_detect.valid     <= 1'b1;
                  acq_trk_detect.peak_time <= cand_centre;
                  state                    <= ST_DONE;
                end else begin
                  cand_centre <= cand_centre + tb_t'(sym_units);
                  dwell_count <= dwell_count + 1'b1;
                  triple_hit  <= 1'b0;
                end
              end else begin
                state <= ST_SEARCH;
              end
            end else if (valid_s1) begin
              triple_hit <= triple_hit | triple_any;
            end
          end

          default: ;
        endcase
      end
    end
  end

endmodule
