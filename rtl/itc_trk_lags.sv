module itc_trk_lags
  import itc_pkg::*;
  import itc_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    clear,
    input tap_t                    peak_tap,
    input tap_t                    symbol_len,
    input logic [STS_BLOCKS_W-1:0] sts_blocks,
    input logic                    carrier_on,
    input logic                    dll_on,
    input logic                    carrier_seeded,
    input logic                    carrier_gear,

    /* verilator lint_off UNUSEDSIGNAL */
    // only the framing labels, taps and outputs of the lags are used
    input acq_stream_t   acq_trk_stream,
    /* verilator lint_on UNUSEDSIGNAL */
    input sfd_decision_t sfd_trk_decision,
    input logic          sfd_trk_match,

    output trk_event_t lags_event_s1
);

  typedef struct packed {
    logic  valid;
    logic  seeded;
    logic  hold;
    corr_t y;
  } lag_t;

  logic              in_frame;
  logic  [LANES-1:0] lane_in_frame;
  logic  [LANES-1:0] lane_lag;
  logic  [LANES-1:0] lane_after_start;
  tap_t              early_tap;
  tap_t              late_tap;

  lag_t              last;
  lag_t              last_next;
  tap_t              last_tap;
  tap_t              last_tap_next;
  logic              prompt_seen;
  lag_t              prompt_found;
  lag_t              early_found;
  lag_t              late_found;
  logic              late_searched;
  sym_t              prompt_sym_found;

  lag_t              prompt;
  /* verilator lint_off UNUSEDSIGNAL */
  // the hold flag gates the seed products only
  lag_t              early;
  lag_t              late;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              late_open;
  sym_t              prompt_sym;

  lag_t              previous;
  sym_t              previous_sym;
  tern_t             previous_decision;

  logic              marker_valid;
  sym_t              marker_sym;
  sym_t              since_marker;
  logic              sequence_ended;
  logic              frozen;
  logic              decision_nonzero;
  logic              paired;
  logic              consecutive;
  logic              take_seed;
  logic              take_carrier;
  logic              take_gear;
  logic              take_weighted;
  logic              take_dll;
  logic              event_valid;
  logic              event_carrier;
  logic              event_dll;
  logic              event_negate;
  corr_t             event_early;
  corr_t             event_prompt;
  corr_t             event_late;
  corr_t             event_previous;

  assign early_tap = peak_tap == '0 ? symbol_len - 1'b1 : peak_tap - 1'b1;
  assign late_tap  = peak_tap == symbol_len - 1'b1 ? '0 : peak_tap + 1'b1;

  // lags in stream order, from the first symbol start on
  always_comb begin
    logic seen;
    logic after_start;
    seen        = in_frame;
    after_start = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      seen = seen || (acq_trk_stream.valid && acq_trk_stream.framed
          && acq_trk_stream.lane[k].sym_start);
      after_start = after_start || (k > 0 && acq_trk_stream.lane[k].sym_start);
      lane_in_frame[k] = seen;
      lane_after_start[k] = after_start;
      lane_lag[k] = seen && acq_trk_stream.valid && acq_trk_stream.framed
          && acq_trk_stream.lane[k].use_lag;
    end
  end

  always_comb begin
    last_next        = last;
    last_tap_next    = last_tap;
    prompt_seen      = 1'b0;
    prompt_found     = '0;
    early_found      = '0;
    late_found       = '0;
    late_searched    = 1'b0;
    prompt_sym_found = '0;
    for (int k = 0; k < LANES; k++) begin
      if (lane_lag[k]) begin
        if ((late_open && !prompt_seen || prompt_seen) && !late_searched) begin
          late_searched     = 1'b1;
          late_found.valid  = acq_trk_stream.lane[k].tap == late_tap;
          late_found.seeded = acq_trk_stream.seeded;
          late_found.hold   = acq_trk_stream.hold;
          late_found.y      = acq_trk_stream.lane[k].y;
        end
        if (!prompt_seen && acq_trk_stream.lane[k].tap == peak_tap) begin
          prompt_seen         = 1'b1;
          late_searched       = 1'b0;
          prompt_found.valid  = 1'b1;
          prompt_found.seeded = acq_trk_stream.seeded;
          prompt_found.hold   = acq_trk_stream.hold;
          prompt_found.y      = acq_trk_stream.lane[k].y;
          early_found.valid   = last_next.valid && last_tap_next == early_tap;
          early_found.seeded  = last_next.seeded;
          early_found.hold    = last_next.hold;
          early_found.y       = last_next.y;
          prompt_sym_found    = acq_trk_stream.sym + sym_t'(lane_after_start[k]);
        end
        last_next.valid  = 1'b1;
        last_next.seeded = acq_trk_stream.seeded;
        last_next.hold   = acq_trk_stream.hold;
        last_next.y      = acq_trk_stream.lane[k].y;
        last_tap_next    = acq_trk_stream.lane[k].tap;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      last       <= '0;
      last_tap   <= '0;
      prompt     <= '0;
      early      <= '0;
      late       <= '0;
      late_open  <= 1'b0;
      prompt_sym <= '0;
    end else if (clear) begin
      in_frame   <= 1'b0;
      last       <= '0;
      last_tap   <= '0;
      prompt     <= '0;
      early      <= '0;
      late       <= '0;
      late_open  <= 1'b0;
      prompt_sym <= '0;
    end else begin
      in_frame  <= lane_in_frame[LANES-1];
      last      <= last_next;
      last_tap  <= last_tap_next;
      late_open <= prompt_seen && !late_searched;
      if (prompt_seen) begin
        prompt     <= prompt_found;
        early      <= early_found;
        late       <= late_found;
        prompt_sym <= prompt_sym_found;
      end else if (late_open && late_searched) begin
        late <= late_found;
      end
      if (sfd_trk_decision.valid && !prompt_seen) begin
        prompt.valid <= 1'b0;
      end
    end
  end

  // sequence end, from the marker symbol that the match fixes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_valid <= 1'b0;
      marker_sym   <= '0;
    end else if (clear) begin
      marker_valid <= 1'b0;
      marker_sym   <= '0;
    end else if (sfd_trk_match && sfd_trk_decision.valid && !marker_valid) begin
      marker_valid <= 1'b1;
      marker_sym   <= sfd_trk_decision.sym + 1'b1;
    end
  end

  assign since_marker = sfd_trk_decision.sym - marker_sym;
  assign frozen = marker_valid
      && (sequence_ended || (!since_marker[SYM_W-1] && since_marker >= sym_t'(sts_blocks)));

  // sticky, so that a payload of more than 2^15 symbols never reopens the loops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_ended <= 1'b0;
    end else if (clear) begin
      sequence_ended <= 1'b0;
    end else if (sfd_trk_decision.valid && frozen) begin
      sequence_ended <= 1'b1;
    end
  end

  // weights from the decisions
  assign decision_nonzero = sfd_trk_decision.decision != TERN_ZERO;
  assign paired = prompt.valid && prompt_sym == sfd_trk_decision.sym;
  assign consecutive = previous.valid && previous_sym + 1'b1 == sfd_trk_decision.sym;

  // the seed products lie in the preamble, so they are taken unweighted
  assign take_seed = carrier_on && !carrier_seeded && !frozen && paired && consecutive
      && !prompt.hold && !previous.hold;

  // gear products lie in the preamble like the seed, so they ignore the young reference
  assign take_gear = carrier_on && carrier_seeded && carrier_gear && !frozen && paired && consecutive
      && !prompt.hold && !previous.hold && prompt.seeded && previous.seeded;

  assign take_weighted = carrier_on && carrier_seeded && !carrier_gear && !frozen && paired
      && consecutive && decision_nonzero && previous_decision != TERN_ZERO && prompt.seeded
      && previous.seeded;

  assign take_carrier = take_gear || take_weighted;

  assign take_dll = dll_on && !frozen && paired && decision_nonzero && early.valid && late.valid
      && prompt.seeded && early.seeded && late.seeded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous          <= '0;
      previous_sym      <= '0;
      previous_decision <= TERN_ZERO;
    end else if (clear) begin
      previous          <= '0;
      previous_sym      <= '0;
      previous_decision <= TERN_ZERO;
    end else if (sfd_trk_decision.valid) begin
      previous          <= paired ? prompt : '0;
      previous_sym      <= sfd_trk_decision.sym;
      previous_decision <= sfd_trk_decision.decision;
    end
  end

  // event register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid   <= 1'b0;
      event_carrier <= 1'b0;
      event_dll     <= 1'b0;
    end else if (sfd_trk_decision.valid || event_valid) begin
      event_valid   <= sfd_trk_decision.valid && !clear && (take_seed || take_carrier || take_dll);
      event_carrier <= sfd_trk_decision.valid && !clear && (take_seed || take_carrier);
      event_dll     <= sfd_trk_decision.valid && !clear && take_dll;
    end
  end

  always_ff @(posedge clk) begin
    if (sfd_trk_decision.valid) begin
      event_negate   <= carrier_seeded && !carrier_gear
          && sfd_trk_decision.decision != previous_decision;
      event_early <= early.y;
      event_prompt <= prompt.y;
      event_late <= late.y;
      event_previous <= previous.y;
    end
  end

  assign lags_event_s1 = '{
          valid: event_valid,
          carrier: event_carrier,
          negate: event_negate,
          dll: event_dll,
          early: event_early,
          prompt: event_prompt,
          late: event_late,
          previous: event_previous
      };

endmodule
