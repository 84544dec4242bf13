module itc_trk
  import itc_pkg::*;
  import itc_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input rx_cfg_t       ctl_rx_cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    // start and abort only
    input cmd_t          ctl_rx_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input sfd_decision_t sfd_trk_decision,
    input logic          sfd_trk_match,

    input rxin_stream_t rxin_trk_stream,
    input acq_detect_t  acq_trk_detect,
    input acq_stream_t  acq_trk_stream,

    output trk_stream_t trk_acq_stream,
    output trk_sym_t    trk_sfd_sym,
    output trk_nco_t    trk_rxin_nco,
    output trk_result_t trk_ctl_result
);

  localparam int unsigned PHASE_W = NCO_TURN_W + NCO_W;
  localparam int unsigned LABEL_STAGES = STREAM_LATENCY - 2;
  localparam int unsigned WORD_AGE_W = 4;
  localparam logic [WORD_AGE_W-1:0] WORD_SETTLE = WORD_AGE_W'(STREAM_LATENCY + 5);

  typedef struct packed {
    logic valid;
    logic framed;
    logic record;
    logic seed_taken;
  } flags_t;

  typedef struct packed {
    tb_t tag;
    logic [LANE_W-1:0] lane;
    logic [PHASE_W-1:0] phase;
    logic signed [PHASE_W-1:0] offset;
    logic [NCO_W-1:0] freq;
  } start_hold_t;

  typedef struct packed {
    logic hold;
    tb_t tag;
    logic [LANES-1:0] use_lag;
    logic [LANES-1:0] sym_start;
    logic [LANES-1:0] skip;
  } labels_t;

  logic                                            rx_start;
  logic                                            rx_abort;
  logic                                            rx_clear;
  logic                                            running;
  logic                                            frame_s0;

  acq_stream_t                                     acq_stream_taken;
  acq_detect_t                                     acq_detect_taken;
  sfd_decision_t                                   sfd_decision_taken;
  logic                                            sfd_match_taken;

  logic                                            frame_start;
  logic          [      LANE_W-1:0]                frame_lane;
  logic                                            frame_framed;
  logic                                            frame_lead;
  logic          [      LANE_W-1:0]                frame_lead_lane;
  logic                                            frame_drop;
  logic          [      LANE_W-1:0]                frame_drop_lane;
  logic                                            frame_skip;
  logic                                            frame_update;
  sym_t                                            frame_update_sym;
  logic                                            frame_update_new;
  logic                                            frame_prompts_ready;

  logic                                            loop_load;
  logic                                            loop_load_seed;
  logic signed   [      RATE_W-1:0]                loop_rate;
  logic signed   [      RATE_W-1:0]                loop_step;

  logic signed   [             1:0]                lead_slip;
  mu_t           [       LANES-1:0]                lane_mu;
  mu_t                                             lead_record_mu;
  logic signed   [      RATE_W-1:0]                delay_rate;
  logic                                            seed_taken;

  flags_t                                          flags_s0;
  labels_t                                         labels_s0;
  logic          [     PHASE_W-1:0]                phase_s0;
  logic signed   [     PHASE_W-1:0]                lane_phase_offset;

  flags_t                                          flags_s1;
  flags_t                                          flags_s2;
  labels_t                                         labels_s1;
  labels_t                                         labels_s2;
  mu_t           [       LANES-1:0]                mu_s1;
  mu_t           [       LANES-1:0]                mu_s2;
  rxs_smp_t      [       LANES-1:0]                smp_s1;
  rxs_smp_t      [       LANES-1:0]                smp_s2;
  rxs_smp_t      [       LANES-1:0]                smp_s3;
  rxs_smp_t      [     3*LANES-1:0]                history;
  rxs_smp_t      [       LANES-1:0][          3:0] window;
  logic          [       LANES-1:0][MU_FRAC_W-1:0] frac;

  flags_t        [LABEL_STAGES-1:0]                flags_pipe;
  labels_t       [LABEL_STAGES-1:0]                labels_pipe;
  corr_smp_t     [       LANES-1:0]                smp_out;

  start_hold_t   [             1:0]                start_hold;
  start_hold_t                                     record_start;
  tb_t                                             start_time;
  logic          [     PHASE_W-1:0]                start_phase;
  logic                                            record_pending;
  logic                                            record_previous;
  sym_t                                            record_sym;
  tb_t                                             record_time;
  mu_t                                             record_mu;
  logic signed   [      RATE_W-1:0]                record_rate;
  logic          [     PHASE_W-1:0]                record_phase;
  logic          [       NCO_W-1:0]                record_freq;
  logic                                            seeded;
  logic                                            seeded_next;
  logic                                            seed_rate_done;
  logic          [  WORD_AGE_W-1:0]                word_age;
  logic                                            seed_allowed;

  assign rx_start = ctl_rx_cmd.start && !ctl_rx_cmd.abort;
  assign rx_abort = ctl_rx_cmd.abort;
  assign rx_clear = ctl_rx_cmd.start || ctl_rx_cmd.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (rx_start || rx_abort) begin
      running <= rx_start;
    end
  end

  assign frame_s0 = rx_start || (running && !rx_abort);

  // inputs of the receive path are dropped in the start and abort cycle, so that nothing
  // of an earlier receive still in flight reaches the framing or the loops
  always_comb begin
    acq_stream_taken         = acq_trk_stream;
    acq_stream_taken.valid   = acq_trk_stream.valid && !rx_clear;
    acq_detect_taken         = acq_trk_detect;
    acq_detect_taken.valid   = acq_trk_detect.valid && !rx_clear;
    sfd_decision_taken       = sfd_trk_decision;
    sfd_decision_taken.valid = sfd_trk_decision.valid && !rx_clear;
    sfd_match_taken          = sfd_trk_match && !rx_clear;
  end

  // symbol framing
  itc_trk_frame u_frame (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (rx_start),
      .abort              (rx_abort),
      .code_len           (ctl_rx_cfg.code.len),
      .peak_tap           (ctl_rx_cfg.cir.peak_tap),
      .acq_trk_detect     (acq_detect_taken),
      .tag_in             (rxin_trk_stream.tag),
      .acq_trk_stream     (acq_stream_taken),
      .lead_slip          (lead_slip),
      .frame_start        (frame_start),
      .frame_lane         (frame_lane),
      .frame_framed       (frame_framed),
      .frame_lead         (frame_lead),
      .frame_lead_lane    (frame_lead_lane),
      .frame_drop         (frame_drop),
      .frame_drop_lane    (frame_drop_lane),
      .frame_skip         (frame_skip),
      .frame_update       (frame_update),
      .frame_update_sym   (frame_update_sym),
      .frame_update_new   (frame_update_new),
      .frame_prompts_ready(frame_prompts_ready)
  );

  // delay ramp, steps and slips
  itc_trk_delay u_delay (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (rx_start),
      .clear          (rx_clear),
      .advance        (frame_s0),
      .peak_zero      (ctl_rx_cfg.cir.peak_tap == '0),
      .frame_lead     (frame_lead),
      .frame_lead_lane(frame_lead_lane),
      .loop_load      (loop_load),
      .loop_load_seed (loop_load_seed),
      .loop_rate      (loop_rate),
      .loop_step      (loop_step),
      .lead_slip      (lead_slip),
      .lane_mu        (lane_mu),
      .record_mu      (lead_record_mu),
      .delay_rate     (delay_rate),
      .seed_taken     (seed_taken)
  );

  // tracking loops
  itc_trk_loops u_loops (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (rx_clear),
      .ctl_rx_cfg      (ctl_rx_cfg),
      .acq_trk_stream  (acq_stream_taken),
      .sfd_trk_decision(sfd_decision_taken),
      .sfd_trk_match   (sfd_match_taken),
      .loop_load       (loop_load),
      .loop_load_seed  (loop_load_seed),
      .loop_rate       (loop_rate),
      .loop_step       (loop_step),
      .trk_rxin_nco    (trk_rxin_nco),
      .trk_ctl_result  (trk_ctl_result)
  );

  // labels of the input cycle
  // the front end flushes at a start, so the samples it shows in the start cycle still belong
  // to the earlier receive
  assign flags_s0.valid      = frame_s0 && !rx_start && rxin_trk_stream.valid;
  assign flags_s0.framed     = frame_s0 && frame_framed;
  assign flags_s0.record     = frame_s0 && frame_update;
  assign flags_s0.seed_taken = frame_s0 && seed_taken;

  always_comb begin
    labels_s0.hold = rxin_trk_stream.hold;
    labels_s0.tag  = rxin_trk_stream.tag;
    for (int k = 0; k < LANES; k++) begin
      labels_s0.use_lag[k]   = !(frame_drop && frame_drop_lane == LANE_W'(k));
      labels_s0.sym_start[k] = frame_start && frame_lane == LANE_W'(k);
      labels_s0.skip[k]      = frame_skip && frame_lead_lane == LANE_W'(k);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_s1 <= '0;
      flags_s2 <= '0;
    end else if (rx_clear || frame_s0) begin
      flags_s1 <= rx_abort ? '0 : flags_s0;
      flags_s2 <= rx_clear ? '0 : flags_s1;
    end
  end

  // input samples, zero outside the receive so that the filter window is defined
  always_ff @(posedge clk) begin
    if (frame_s0) begin
      labels_s1 <= labels_s0;
      labels_s2 <= labels_s1;
      mu_s1     <= lane_mu;
      mu_s2     <= mu_s1;
      smp_s1    <= flags_s0.valid ? rxin_trk_stream.smp : '0;
      smp_s2    <= rx_start ? '0 : smp_s1;
      smp_s3    <= rx_start ? '0 : smp_s2;
    end
  end

  // tap-0 time and phase of the symbol, then its record at the update sample
  assign phase_s0 = {rxin_trk_stream.nco_turns, rxin_trk_stream.nco_phase};

  always_comb begin
    logic signed [PHASE_W-1:0] freq;
    freq = PHASE_W'($signed(rxin_trk_stream.nco_freq));
    unique case (frame_lane)
      LANE_W'(1): lane_phase_offset = freq;
      LANE_W'(2): lane_phase_offset = freq <<< 1;
      default:    lane_phase_offset = '0;
    endcase
  end

  // the lane offsets are added a cycle later, after the start has been placed
  always_ff @(posedge clk) begin
    if (frame_s0 && frame_start) begin
      start_hold[0] <= '{
          tag: rxin_trk_stream.tag,
          lane: frame_lane,
          phase: phase_s0,
          offset: lane_phase_offset,
          freq: rxin_trk_stream.nco_freq
      };
      start_hold[1] <= start_hold[0];
    end
  end

  // an update sample ahead of a start in its own cycle belongs to the earlier symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending  <= 1'b0;
      record_previous <= 1'b0;
    end else begin
      record_pending  <= frame_s0 && frame_update;
      record_previous <= frame_s0 && frame_update && frame_start && !frame_update_new;
    end
  end

  assign record_start = start_hold[record_previous];
  assign start_time   = record_start.tag + (tb_t'(record_start.lane) << UNIT_SHIFT);
  assign start_phase  = record_start.phase + record_start.offset;

  // held until it reaches the output, at least a symbol before the next one
  always_ff @(posedge clk) begin
    if (frame_s0 && frame_lead) begin
      record_mu   <= lead_record_mu;
      record_rate <= delay_rate;
    end
    if (frame_s0 && frame_update) begin
      record_sym <= frame_update_sym;
    end
  end

  always_ff @(posedge clk) begin
    if (record_pending) begin
      record_time  <= start_time;
      record_phase <= start_phase;
      record_freq  <= record_start.freq;
    end
  end

  // four-sample windows, moved by the integer part of mu
  assign history = {smp_s1, smp_s2, smp_s3};

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [1:0] base;
      int first;
      base    = 2'(mu_s2[k] >>> MU_FRAC_W);
      frac[k] = mu_s2[k][MU_FRAC_W-1:0];
      first   = LANES + k + int'(base) - 1;
      for (int d = 0; d < 4; d++) begin
        window[k][d] = history[first+d];
      end
    end
  end

  // cubic farrow filter per lane
  for (genvar k = 0; k < LANES; k++) begin : g_lane
    itc_trk_farrow u_farrow (
        .clk    (clk),
        .pipe_en(frame_s0),
        .window (window[k]),
        .frac   (frac[k]),
        .smp_s6 (smp_out[k])
    );
  end

  // labels alongside the filter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_pipe <= '0;
    end else if (rx_clear || frame_s0) begin
      flags_pipe <= rx_clear ? '0 : {flags_pipe[LABEL_STAGES-2:0], flags_s2};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      labels_pipe <= '0;
    end else if (frame_s0) begin
      labels_pipe <= {labels_pipe[LABEL_STAGES-2:0], labels_s2};
    end
  end

  // seeded, from the two prompts or from the carrier seed word and rate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_age       <= '0;
      seed_rate_done <= 1'b0;
    end else if (rx_clear) begin
      word_age       <= '0;
      seed_rate_done <= 1'b0;
    end else begin
      if (trk_rxin_nco.valid && word_age != '1) begin
        word_age <= word_age + 1'b1;
      end
      if (flags_pipe[LABEL_STAGES-1].seed_taken) begin
        seed_rate_done <= 1'b1;
      end
    end
  end

  always_comb begin
    if (ctl_rx_cfg.trk.carrier_shift == '0) begin
      seed_allowed = frame_prompts_ready;
    end else begin
      seed_allowed = trk_rxin_nco.valid && word_age >= WORD_SETTLE
          && (seed_rate_done || flags_pipe[LABEL_STAGES-1].seed_taken);
    end
  end

  assign seeded_next = seeded
      || (seed_allowed && flags_pipe[LABEL_STAGES-2].framed
          && labels_pipe[LABEL_STAGES-2].sym_start == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded <= 1'b0;
    end else if (rx_clear || frame_s0) begin
      seeded <= !rx_clear && seeded_next;
    end
  end

  // output stream and record
  always_comb begin
    trk_acq_stream.valid  = flags_pipe[LABEL_STAGES-1].valid;
    trk_acq_stream.hold   = labels_pipe[LABEL_STAGES-1].hold;
    trk_acq_stream.framed = flags_pipe[LABEL_STAGES-1].framed;
    trk_acq_stream.seeded = seeded;
    trk_acq_stream.tag    = labels_pipe[LABEL_STAGES-1].tag;
    for (int k = 0; k < LANES; k++) begin
      trk_acq_stream.lane[k].use_lag   = labels_pipe[LABEL_STAGES-1].use_lag[k];
      trk_acq_stream.lane[k].sym_start = labels_pipe[LABEL_STAGES-1].sym_start[k];
      trk_acq_stream.lane[k].skip      = labels_pipe[LABEL_STAGES-1].skip[k];
      trk_acq_stream.lane[k].smp       = smp_out[k];
    end
  end

  assign trk_sfd_sym.valid      = flags_pipe[LABEL_STAGES-1].record;
  assign trk_sfd_sym.sym        = record_sym;
  assign trk_sfd_sym.start_time = record_time;
  assign trk_sfd_sym.mu         = record_mu;
  assign trk_sfd_sym.rate       = record_rate;
  assign trk_sfd_sym.nco_phase  = record_phase[NCO_W-1:0];
  assign trk_sfd_sym.nco_turns  = record_phase[PHASE_W-1:NCO_W];
  assign trk_sfd_sym.nco_freq   = record_freq;

endmodule
