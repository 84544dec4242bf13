module itc_sfd
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // only some fields are read
    input rx_cfg_t     ctl_rx_cfg,
    input cmd_t        ctl_rx_cmd,
    input acq_stream_t acq_sfd_stream,
    input fpd_result_t fpd_sfd_result,
    input cir_status_t cir_sfd_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input trk_sym_t    trk_sfd_sym,

    output sfd_decision_t sfd_trk_decision,
    output logic          sfd_ctl_match,
    output sfd_result_t   sfd_ctl_result
);

  localparam int unsigned REF_W = 21;
  localparam int unsigned REF_LOG2 = 6;
  localparam int unsigned COUNT_W = REF_LOG2 + 1;
  localparam int unsigned SCALED_REF_W = REF_W + COUNT_W + 1;
  localparam int unsigned DOT_W = CORR_W + SCALED_REF_W + 1;
  localparam int unsigned POWER_W = 2 * REF_W;
  localparam int unsigned RECORDS = 4;
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned HISTORY = SFD_LEN_MAX;
  localparam int unsigned MATCH_W = $clog2(SFD_LEN_MAX + 1);
  localparam logic [MATCH_W-1:0] FILL_FULL = MATCH_W'(SFD_LEN_MAX);
  localparam int unsigned RUN_W = 16;
  localparam logic [RUN_W-1:0] RUN_FULL = '1;
  localparam int unsigned HEAD_W = $clog2(SFD_HEAD_OTHERS + 2);
  localparam logic [HEAD_W-1:0] HEAD_FULL = HEAD_W'(SFD_HEAD_OTHERS + 1);
  localparam int unsigned X_W = TB_W + 8;
  localparam int unsigned RESULT_STAGES = 7;
  localparam int unsigned DIST_W = SYM_W + 1;
  localparam int unsigned RATE_PROD_W = RATE_W + 17;
  localparam int unsigned PERIOD_W = 30;
  localparam int unsigned HALF_W = PERIOD_W / 2;
  localparam int unsigned EXTRA_W = X_W;
  localparam logic [COUNT_W-1:0] REF_FULL = COUNT_W'(1 << REF_LOG2);

  typedef enum logic [1:0] {
    REF_POWER_I,
    REF_POWER_Q,
    REF_SCALE_I,
    REF_SCALE_Q
  } ref_term_e;

  function automatic tern_t negate(tern_t value);
    return {value[0] && !value[1], value[0]};
  endfunction

  logic                              rx_start;
  logic                              rx_abort;
  logic                              rx_flush;
  logic                              running;
  logic                              stream_take;

  // prompt lane
  logic                              prompt_any;
  logic          [       LANE_W-1:0] prompt_lane;
  logic                              prompt_next;
  logic                              sym_start_any;
  logic                              sym_seen;
  logic                              prompt_take;
  logic                              clear_in;
  logic                              restart_in;
  logic                              restart_taken;
  logic                              prompt_s1;
  logic                              held_s1;
  logic                              clear_s1;
  logic                              restart_s1;
  sym_t                              sym_s1;
  corr_t                             y_s1;

  // decision pipeline
  logic                              prompt_s2;
  logic                              held_s2;
  logic                              clear_s2;
  logic                              restart_s2;
  sym_t                              sym_s2;
  corr_t                             y_s2;
  logic signed   [        DOT_W-1:0] dot_s2;
  tern_t                             decision;

  // reference
  logic signed   [        REF_W-1:0] ref_i;
  logic signed   [        REF_W-1:0] ref_q;
  logic          [      COUNT_W-1:0] ref_count;
  logic                              ref_empty;
  logic                              ref_restart;
  logic          [      POWER_W-1:0] power_i;
  logic          [      POWER_W-1:0] power_q;
  logic          [      POWER_W-1:0] power;
  ref_term_e                         ref_term;
  logic signed   [        REF_W-1:0] term_a;
  logic signed   [        REF_W-1:0] term_b;
  logic signed   [      POWER_W-1:0] term_product;
  logic signed   [ SCALED_REF_W-1:0] scaled_ref_i;
  logic signed   [ SCALED_REF_W-1:0] scaled_ref_q;
  logic signed   [        REF_W-1:0] base_i;
  logic signed   [        REF_W-1:0] base_q;
  logic signed   [        REF_W-1:0] plus_i;
  logic signed   [        REF_W-1:0] plus_q;
  logic signed   [        REF_W-1:0] minus_i;
  logic signed   [        REF_W-1:0] minus_q;

  // decisions and match
  sfd_decision_t                     decision_out;
  tern_t         [      HISTORY-1:0] history;
  tern_t         [  SFD_LEN_MAX-1:0] pattern;
  logic          [      MATCH_W-1:0] agree_next;
  logic          [      MATCH_W-1:0] agree_old;
  logic                              search_now;
  logic                              count_hit;
  logic                              match_now;
  logic                              matched;
  logic                              match_pulse;

  // negated pattern
  tern_t         [  SFD_LEN_MAX-1:0] negated_aligned;
  logic          [  SFD_LEN_MAX-1:0] window_aligned;
  tern_t         [  SFD_LEN_MAX-1:0] negated_expect;
  logic          [  SFD_LEN_MAX-1:0] window_mask;
  tern_t         [  SFD_LEN_MAX-1:0] probe;
  tern_t         [  SFD_LEN_MAX-1:0] probe_feed;
  logic          [    SFD_LEN_W-1:0] probe_left;
  logic                              probe_on;
  logic          [  SFD_LEN_MAX-1:0] probe_hits;
  logic          [  SFD_LEN_MAX-1:0] hits_q;
  logic                              hits_valid;
  logic                              hits_last;
  logic          [      MATCH_W-1:0] hits_count;
  logic                              count_valid;
  logic                              count_last;
  logic          [      MATCH_W-1:0] negated_threshold;
  logic                              negated_armed;
  logic                              fill_open;
  logic          [      MATCH_W-1:0] fill;
  logic                              fill_full;
  logic          [      HISTORY-2:0] negated_hits;
  logic          [      MATCH_W-1:0] negated_next;
  logic          [      MATCH_W-1:0] negated_old;
  logic                              negated_hit;
  logic                              refuse_now;
  logic                              refuse_pulse;
  logic                              refused;
  sym_t                              marker_sym;
  logic                              cir_short;
  sym_t                              short_distance;
  tap_t                              back_window;
  logic                              taps_wrap;

  // run since the restart
  logic                              run_join;
  tern_t                             run_entry;
  logic          [        RUN_W-1:0] run_length;
  logic          [        RUN_W-1:0] run_others;
  logic          [       HEAD_W-1:0] run_head_others;
  logic                              run_qualified;

  // timestamp inputs
  trk_sym_t      [      RECORDS-1:0] records;
  trk_sym_t                          marker_record;
  logic                              marker_seen;
  logic                              acc_done_seen;
  logic                              fp_seen;
  logic signed   [     OFFSET_W-1:0] fp_offset;
  logic signed   [       FRAC_W-1:0] fp_frac;
  logic                              result_ready;
  logic                              result_done;
  logic          [RESULT_STAGES-1:0] stage_valid;
  tb_t                               timestamp;

  // accumulation averages and marker reference
  logic                              avg_ready;
  tb_t                               avg_base_time;
  logic signed   [          X_W-1:0] avg_mean_x;
  sym_t                              avg_first_sym;
  sym_t                              avg_last_sym;
  tb_t                               avg_centre_time;
  logic          [        NCO_W-1:0] avg_centre_phase;
  logic          [        NCO_W-1:0] avg_centre_freq;
  // read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              avg_missing;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [        TAP_W+5:0] taps_64;
  tap_t                              taps;
  tap_t                              taps_half;
  tap_t                              window_max;
  logic signed   [  RATE_PROD_W-1:0] rate_product_s1;
  logic          [       DIST_W-1:0] distance_s1;
  logic          [       DIST_W-1:0] distance_s2;
  logic signed   [     PERIOD_W-1:0] period_s2;
  logic signed   [  DIST_W+HALF_W:0] extra_low_s3;
  logic signed   [  DIST_W+HALF_W:0] extra_high_s3;
  logic signed   [      EXTRA_W-1:0] extra_s4;
  logic signed   [          X_W-1:0] reference_s5;
  tb_t                               small_s6;

  assign rx_start    = ctl_rx_cmd.start && !ctl_rx_cmd.abort;
  assign taps        = {ctl_rx_cfg.code.len, 3'd0};
  assign taps_half   = {1'b0, ctl_rx_cfg.code.len, 2'd0};
  assign window_max  = taps_half - 1'b1;
  assign taps_64     = {ctl_rx_cfg.code.len, 9'd0};
  assign rx_abort    = ctl_rx_cmd.abort;
  assign rx_flush    = rx_start || rx_abort;

  // inputs are dropped in the cycle of start or abort, so nothing in flight reaches the new receive
  assign stream_take = running && !rx_flush && acq_sfd_stream.valid && acq_sfd_stream.framed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (rx_start || rx_abort) begin
      running <= rx_start;
    end
  end

  // prompt lane
  always_comb begin
    prompt_any  = 1'b0;
    prompt_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (acq_sfd_stream.lane[l].tap == ctl_rx_cfg.cir.peak_tap && acq_sfd_stream.lane[l].use_lag) begin
        prompt_any  = 1'b1;
        prompt_lane = LANE_W'(l);
      end
    end
    prompt_next = 1'b0;
    for (int l = 1; l < LANES; l++) begin
      if (LANE_W'(l) <= prompt_lane && acq_sfd_stream.lane[l].sym_start) begin
        prompt_next = 1'b1;
      end
    end
  end

  assign clear_in = acq_sfd_stream.hold;

  // a tap-p lane ahead of the first symbol start belongs to no framed symbol
  always_comb begin
    sym_start_any = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      sym_start_any = sym_start_any || acq_sfd_stream.lane[l].sym_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_seen <= 1'b0;
    end else if (rx_start || rx_abort) begin
      sym_seen <= 1'b0;
    end else if (stream_take && sym_start_any) begin
      sym_seen <= 1'b1;
    end
  end

  assign prompt_take = prompt_any && (sym_seen || prompt_next || acq_sfd_stream.lane[0].sym_start);

  // first prompt of the receive in a seeded cycle
  assign restart_in  = prompt_take && acq_sfd_stream.seeded && !restart_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_taken <= 1'b0;
    end else if (rx_start || rx_abort) begin
      restart_taken <= 1'b0;
    end else if (stream_take && restart_in) begin
      restart_taken <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_s1  <= 1'b0;
      clear_s1   <= 1'b0;
      restart_s1 <= 1'b0;
    end else begin
      prompt_s1  <= stream_take && prompt_take;
      clear_s1   <= stream_take && clear_in;
      restart_s1 <= stream_take && restart_in;
    end
  end

  // s1: prompt lane select
  always_ff @(posedge clk) begin
    if (acq_sfd_stream.valid && prompt_any) begin
      held_s1 <= acq_sfd_stream.hold;
      sym_s1  <= acq_sfd_stream.sym + sym_t'(prompt_next);
      y_s1    <= acq_sfd_stream.lane[prompt_lane].y;
    end
  end

  // s2: projection on the reference scaled by 2n
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_s2  <= 1'b0;
      clear_s2   <= 1'b0;
      restart_s2 <= 1'b0;
    end else begin
      prompt_s2  <= prompt_s1 && !rx_flush;
      clear_s2   <= clear_s1 && !rx_flush;
      restart_s2 <= restart_s1 && !rx_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (prompt_s1) begin
      held_s2 <= held_s1;
      sym_s2  <= sym_s1;
      y_s2    <= y_s1;
      dot_s2  <= DOT_W'(y_s1.i) * DOT_W'(scaled_ref_i) + DOT_W'(y_s1.q) * DOT_W'(scaled_ref_q);
    end
  end

  // the seeded restart clears the reference ahead of its own decision
  assign ref_restart = restart_s2 && !matched;

  // decision, then ordered updates
  always_comb begin
    if (held_s2) begin
      decision = TERN_ZERO;
    end else if (ref_empty || ref_restart) begin
      decision = TERN_PLUS;
    end else if (dot_s2 > DOT_W'($signed({1'b0, power}))) begin
      decision = TERN_PLUS;
    end else if (dot_s2 < -DOT_W'($signed({1'b0, power}))) begin
      decision = TERN_MINUS;
    end else begin
      decision = TERN_ZERO;
    end
  end

  // both update candidates are formed beside the decision compare, which only selects
  always_comb begin
    if (ref_restart) begin
      base_i = '0;
      base_q = '0;
    end else if (ref_count == REF_FULL) begin
      base_i = ref_i - (ref_i >>> REF_LOG2);
      base_q = ref_q - (ref_q >>> REF_LOG2);
    end else begin
      base_i = ref_i;
      base_q = ref_q;
    end
  end

  assign plus_i  = base_i + REF_W'(y_s2.i);
  assign plus_q  = base_q + REF_W'(y_s2.q);
  assign minus_i = base_i - REF_W'(y_s2.i);
  assign minus_q = base_q - REF_W'(y_s2.q);

  // ref_empty mirrors ref_count == 0 as a flop, to keep the count compare off the match path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count <= '0;
      ref_empty <= 1'b1;
    end else if (rx_start) begin
      ref_count <= '0;
      ref_empty <= 1'b1;
    end else if (running) begin
      if (ref_restart) begin
        ref_count <= COUNT_W'(decision != TERN_ZERO);
        ref_empty <= decision == TERN_ZERO;
      end else if (prompt_s2 && !matched && decision != TERN_ZERO && ref_count != REF_FULL) begin
        ref_count <= ref_count + 1'b1;
        ref_empty <= 1'b0;
      end
      if (clear_s2 && !matched && !match_now) begin
        ref_count <= '0;
        ref_empty <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_start) begin
      ref_i <= '0;
      ref_q <= '0;
    end else if (running) begin
      if (prompt_s2 && !matched && decision == TERN_PLUS) begin
        ref_i <= plus_i;
        ref_q <= plus_q;
      end else if (prompt_s2 && !matched && decision == TERN_MINUS) begin
        ref_i <= minus_i;
        ref_q <= minus_q;
      end else if (ref_restart) begin
        ref_i <= '0;
        ref_q <= '0;
      end
      if (clear_s2 && !matched && !match_now) begin
        ref_i <= '0;
        ref_q <= '0;
      end
    end
  end

  // reference power and scaled reference
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_term <= REF_POWER_I;
    end else if (running) begin
      ref_term <= ref_term_e'(ref_term + 1'b1);
    end
  end

  always_comb begin
    unique case (ref_term)
      REF_POWER_I: begin
        term_a = ref_i;
        term_b = ref_i;
      end
      REF_POWER_Q: begin
        term_a = ref_q;
        term_b = ref_q;
      end
      REF_SCALE_I: begin
        term_a = ref_i;
        term_b = REF_W'({ref_count, 1'b0});
      end
      REF_SCALE_Q: begin
        term_a = ref_q;
        term_b = REF_W'({ref_count, 1'b0});
      end
    endcase
  end

  assign term_product = POWER_W'(term_a) * POWER_W'(term_b);

  // the four terms share one multiplier and settle six cycles after an update, long before the next
  // prompt
  always_ff @(posedge clk) begin
    if (running) begin
      unique case (ref_term)
        REF_POWER_I: power_i <= term_product;
        REF_POWER_Q: power_q <= term_product;
        REF_SCALE_I: scaled_ref_i <= SCALED_REF_W'(term_product);
        REF_SCALE_Q: scaled_ref_q <= SCALED_REF_W'(term_product);
      endcase
      power <= power_i + power_q;
    end
  end

  // decisions out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_out <= '0;
    end else begin
      decision_out.valid <= running && !rx_flush && prompt_s2;
      if (prompt_s2) begin
        decision_out.sym      <= sym_s2;
        decision_out.decision <= decision;
      end
    end
  end

  assign sfd_trk_decision = decision_out;

  // pattern and match
  always_comb begin
    for (int m = 0; m < SFD_LEN_MAX; m++) begin
      if (ctl_rx_cfg.sfd.pos[m] && !ctl_rx_cfg.sfd.neg[m]) begin
        pattern[m] = TERN_PLUS;
      end else if (ctl_rx_cfg.sfd.neg[m] && !ctl_rx_cfg.sfd.pos[m]) begin
        pattern[m] = TERN_MINUS;
      end else begin
        pattern[m] = TERN_ZERO;
      end
    end
  end

  // agreement of the older M - 1 decisions, ready long before the next decision
  always_comb begin
    agree_next = '0;
    for (int i = 0; i < HISTORY - 1; i++) begin
      if (SFD_LEN_W'(i) < ctl_rx_cfg.sfd.len - 1'b1
          && history[i] == pattern[ctl_rx_cfg.sfd.len - SFD_LEN_W'(2) - SFD_LEN_W'(i)]) begin
        agree_next = agree_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      agree_old <= agree_next;
    end
  end

  assign count_hit = agree_old + MATCH_W'(decision == pattern[ctl_rx_cfg.sfd.len - 1'b1])
      >= MATCH_W'(ctl_rx_cfg.sfd.match_min);

  // negated pattern aligned with the history, newest decision at index 0
  always_comb begin
    for (int i = 0; i < SFD_LEN_MAX; i++) begin
      window_aligned[i]  = SFD_LEN_W'(i) < ctl_rx_cfg.sfd.len;
      negated_aligned[i] = TERN_ZERO;
      if (window_aligned[i]) begin
        negated_aligned[i] = negate(pattern[ctl_rx_cfg.sfd.len-SFD_LEN_W'(1)-SFD_LEN_W'(i)]);
      end
    end
  end

  // negated threshold, one noiseless window of preamble and pattern head per cycle after start
  always_comb begin
    for (int i = 0; i < SFD_LEN_MAX; i++) begin
      probe_hits[i] = window_mask[i] && probe[i] == negated_expect[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      negated_expect    <= '0;
      window_mask       <= '0;
      probe             <= '0;
      probe_feed        <= '0;
      probe_left        <= '0;
      probe_on          <= 1'b0;
      hits_q            <= '0;
      hits_valid        <= 1'b0;
      hits_last         <= 1'b0;
      hits_count        <= '0;
      count_valid       <= 1'b0;
      count_last        <= 1'b0;
      negated_threshold <= '0;
      negated_armed     <= 1'b0;
    end else if (rx_abort) begin
      probe_on      <= 1'b0;
      hits_valid    <= 1'b0;
      count_valid   <= 1'b0;
      negated_armed <= 1'b0;
    end else if (rx_start) begin
      negated_expect    <= negated_aligned;
      window_mask       <= window_aligned;
      probe             <= {SFD_LEN_MAX{TERN_PLUS}};
      probe_feed        <= pattern;
      probe_left        <= ctl_rx_cfg.sfd.len;
      probe_on          <= 1'b1;
      hits_valid        <= 1'b0;
      count_valid       <= 1'b0;
      negated_threshold <= MATCH_W'(ctl_rx_cfg.sfd.match_min);
      negated_armed     <= 1'b0;
    end else begin
      if (probe_on) begin
        probe      <= {probe[SFD_LEN_MAX-2:0], probe_feed[0]};
        probe_feed <= {TERN_ZERO, probe_feed[SFD_LEN_MAX-1:1]};
        probe_left <= probe_left - 1'b1;
        probe_on   <= probe_left != '0;
        hits_q     <= probe_hits;
      end
      hits_valid  <= probe_on;
      hits_last   <= probe_on && probe_left == '0;
      count_valid <= hits_valid;
      count_last  <= hits_valid && hits_last;
      if (hits_valid) begin
        hits_count <= MATCH_W'($countones(hits_q));
      end
      if (count_valid && hits_count >= negated_threshold) begin
        negated_threshold <= hits_count + 1'b1;
      end
      if (count_valid && count_last) begin
        negated_armed <= 1'b1;
      end
    end
  end

  // negated agreement
  always_comb begin
    negated_hits = '0;
    for (int i = 0; i < HISTORY - 1; i++) begin
      negated_hits[i] = window_mask[i+1] && history[i] == negated_expect[i+1];
    end
  end

  assign negated_next = MATCH_W'($countones(negated_hits));

  always_ff @(posedge clk) begin
    if (running) begin
      negated_old <= negated_next;
    end
  end

  // number of the next decision since the seeded restart or the last held clear after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open <= 1'b0;
      fill      <= '0;
    end else if (rx_start || rx_abort) begin
      fill_open <= 1'b0;
      fill      <= '0;
    end else if (running) begin
      if (prompt_s2 && ref_restart) begin
        fill_open <= 1'b1;
      end
      if (clear_s2) begin
        fill <= '0;
      end else if (prompt_s2 && ref_restart) begin
        fill <= MATCH_W'(1);
      end else if (prompt_s2 && fill_open && fill != FILL_FULL) begin
        fill <= fill + 1'b1;
      end
    end
  end

  assign fill_full = fill >= MATCH_W'(ctl_rx_cfg.sfd.len - 1'b1);

  // decision i - M + 1 joins the run at decision i, so the run is complete one decision ahead of
  // the window that reads it
  assign run_join  = fill >= MATCH_W'(ctl_rx_cfg.sfd.len);
  assign run_entry = history[ctl_rx_cfg.sfd.len-SFD_LEN_W'(2)];

  // both counts stop at all ones, and a stopped run is never qualified
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_length      <= '0;
      run_others      <= '0;
      run_head_others <= '0;
    end else if (rx_start || rx_abort) begin
      run_length      <= '0;
      run_others      <= '0;
      run_head_others <= '0;
    end else if (running) begin
      if (clear_s2 || (prompt_s2 && ref_restart)) begin
        run_length      <= '0;
        run_others      <= '0;
        run_head_others <= '0;
      end else if (prompt_s2 && run_join) begin
        if (run_length != RUN_FULL) begin
          run_length <= run_length + 1'b1;
        end
        if (run_entry != TERN_PLUS && run_others != RUN_FULL) begin
          run_others <= run_others + 1'b1;
        end
        if (run_entry != TERN_PLUS && run_length >= RUN_W'(SFD_HEAD_SKIP)
            && run_length < RUN_W'(SFD_HEAD_LEN)
            && run_head_others != HEAD_FULL) begin
          run_head_others <= run_head_others + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_qualified <= 1'b0;
    end else if (running) begin
      run_qualified <= run_length >= RUN_W'(SFD_RUN_MIN)
          && run_head_others <= HEAD_W'(SFD_HEAD_OTHERS)
          && {run_others, SFD_RUN_RATIO_LOG2'(0)} <= {SFD_RUN_RATIO_LOG2'(0), run_length}
          && run_length != RUN_FULL && run_others != RUN_FULL;
    end
  end

  // windows after the restart only, and the count decides a tie
  assign search_now = running && prompt_s2 && !matched && !refused && fill_full && !ref_restart;
  assign negated_hit = negated_armed
      && negated_old + MATCH_W'(decision == negated_expect[0]) >= negated_threshold;
  assign match_now = search_now && count_hit && run_qualified;
  assign refuse_now = search_now && (count_hit ? !run_qualified : negated_hit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history      <= '0;
      matched      <= 1'b0;
      match_pulse  <= 1'b0;
      refuse_pulse <= 1'b0;
      refused      <= 1'b0;
      marker_sym   <= '0;
    end else if (rx_start || rx_abort) begin
      history      <= '0;
      matched      <= 1'b0;
      match_pulse  <= 1'b0;
      refuse_pulse <= 1'b0;
      refused      <= 1'b0;
      marker_sym   <= '0;
    end else begin
      match_pulse  <= match_now;
      refuse_pulse <= refuse_now;
      if (running && prompt_s2) begin
        history <= {history[HISTORY-2:0], decision};
      end
      if (match_now) begin
        matched    <= 1'b1;
        marker_sym <= sym_s2 + 1'b1;
      end
      if (refuse_pulse) begin
        refused <= 1'b1;
      end
    end
  end

  assign sfd_ctl_match = match_pulse;

  // cir short when the last symbol of the accumulation is at or after the first pattern symbol, or
  // one symbol earlier when the taps read below the peak wrap through tap 0, because those taps
  // hold the symbol after the one they were accumulated in
  assign back_window = (ctl_rx_cfg.fpd.sb_window < taps_half) ? ctl_rx_cfg.fpd.sb_window : window_max;
  assign taps_wrap = {1'b0, ctl_rx_cfg.cir.peak_tap} < {1'b0, back_window} + (TAP_W + 1)'(4);
  assign short_distance = cir_sfd_status.final_sym
      - (marker_sym - sym_t'(ctl_rx_cfg.sfd.len) - sym_t'(taps_wrap));

  // marker record, first path and accumulation status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records       <= '0;
      marker_seen   <= 1'b0;
      acc_done_seen <= 1'b0;
      fp_seen       <= 1'b0;
    end else if (rx_start || rx_abort) begin
      records       <= '0;
      marker_seen   <= 1'b0;
      acc_done_seen <= 1'b0;
      fp_seen       <= 1'b0;
    end else if (running) begin
      if (trk_sfd_sym.valid) begin
        records[trk_sfd_sym.sym[RECORD_W-1:0]] <= trk_sfd_sym;
      end
      if (matched && !marker_seen && records[marker_sym[RECORD_W-1:0]].valid
          && records[marker_sym[RECORD_W-1:0]].sym == marker_sym) begin
        marker_seen <= 1'b1;
      end
      if (cir_sfd_status.acc_done) begin
        acc_done_seen <= 1'b1;
      end
      if (fpd_sfd_result.valid) begin
        fp_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_start) begin
      marker_record <= '0;
    end else if (matched && !marker_seen) begin
      marker_record <= records[marker_sym[RECORD_W-1:0]];
    end
    if (running && !rx_flush && fpd_sfd_result.valid) begin
      fp_offset <= fpd_sfd_result.fp_offset;
      fp_frac   <= fpd_sfd_result.fp_frac;
    end
    if (match_pulse) begin
      cir_short <= !acc_done_seen || !short_distance[SYM_W-1];
    end else if (refuse_pulse) begin
      cir_short <= 1'b1;
    end
  end

  // accumulation averages
  itc_sfd_avg #(
      .X_W(X_W)
  ) u_avg (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_start        (rx_start),
      .rx_abort        (rx_abort),
      .running         (running),
      .trk_sfd_sym     (trk_sfd_sym),
      .cir_sfd_status  (cir_sfd_status),
      .avg_ready       (avg_ready),
      .avg_base_time   (avg_base_time),
      .avg_mean_x      (avg_mean_x),
      .avg_first_sym   (avg_first_sym),
      .avg_last_sym    (avg_last_sym),
      .avg_centre_time (avg_centre_time),
      .avg_centre_phase(avg_centre_phase),
      .avg_centre_freq (avg_centre_freq),
      .avg_missing     (avg_missing)
  );

  assign result_ready = running && !result_done
      && (refused || (marker_seen && (cir_short || (fp_seen && avg_ready))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_done <= 1'b0;
      stage_valid <= '0;
    end else if (rx_start || rx_abort) begin
      result_done <= 1'b0;
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[RESULT_STAGES-2:0], result_ready};
      if (result_ready) begin
        result_done <= 1'b1;
      end
    end
  end

  // marker reference, the mean accumulated start carried to the marker at the tracked period
  always_ff @(posedge clk) begin
    if (result_ready) begin
      rate_product_s1 <= $signed({1'b0, taps_64}) * marker_record.rate;
      distance_s1 <= DIST_W'(sym_t'(marker_sym - avg_first_sym))
          + DIST_W'(sym_t'(marker_sym - avg_last_sym));
    end
    if (stage_valid[0]) begin
      period_s2 <= $signed(
          {1'b0, taps, 18'd0}
      ) - PERIOD_W'((rate_product_s1 + RATE_PROD_W'(1 << 19)) >>> 20);
      distance_s2 <= distance_s1;
    end
    if (stage_valid[1]) begin
      extra_low_s3  <= $signed({1'b0, distance_s2}) * $signed({1'b0, period_s2[HALF_W-1:0]});
      extra_high_s3 <= $signed({1'b0, distance_s2}) * $signed(period_s2[PERIOD_W-1:HALF_W]);
    end
    if (stage_valid[2]) begin
      extra_s4 <= (EXTRA_W'(extra_high_s3) <<< HALF_W) + EXTRA_W'(extra_low_s3);
    end
    if (stage_valid[3]) begin
      reference_s5 <= avg_mean_x + X_W'((extra_s4 + EXTRA_W'(1 << 4)) >>> 5);
    end
    if (stage_valid[4]) begin
      small_s6 <= TB_W'((reference_s5 + X_W'(1 << 7)) >>> 8) +
          ((TB_W'($signed({1'b0, ctl_rx_cfg.cir.peak_tap})) + TB_W'(fp_offset)) << UNIT_SHIFT) +
          TB_W'(fp_frac);
    end
    if (stage_valid[5]) begin
      timestamp <= cir_short ? '0 : avg_base_time + small_s6;
    end
  end

  always_comb begin
    sfd_ctl_result              = '0;
    sfd_ctl_result.valid        = stage_valid[RESULT_STAGES-1];
    sfd_ctl_result.cir_short    = cir_short;
    sfd_ctl_result.timestamp    = timestamp;
    sfd_ctl_result.marker_sym   = marker_sym;
    sfd_ctl_result.marker       = marker_record;
    sfd_ctl_result.centre_time  = cir_short ? '0 : avg_centre_time;
    sfd_ctl_result.centre_phase = cir_short ? '0 : avg_centre_phase;
    sfd_ctl_result.centre_freq  = cir_short ? '0 : avg_centre_freq;
  end

endmodule
