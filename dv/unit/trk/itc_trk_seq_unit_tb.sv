module itc_trk_seq_unit_tb
  import itc_pkg::*;
#(
    parameter int CODE_LEN = 8,
    parameter int PEAK_TAP = 20,
    parameter int ACQ_DELAY = 27,
    parameter int DECISION_DELAY = 3,
    parameter int DETECT_CYCLE = 40,
    parameter int PROMPT_AMPLITUDE = 4000,
    parameter int RATE_RATIO = 537731282
) (
    input logic clk,
    input logic rst_n,

    input logic        run,
    input logic        restart,
    input logic [15:0] marker_sym,
    input logic [15:0] stop_sym,
    input logic [ 4:0] carrier_shift,
    input logic [15:0] turn_step,
    input logic [15:0] zero_first,
    input logic [15:0] zero_last,

    output logic        done,
    output logic [31:0] freq_changes_before,
    output logic [31:0] freq_changes_after,
    output logic [31:0] offset_changes_after,
    output logic [31:0] decisions_past_limit,
    output logic [15:0] last_record_sym,
    output logic [31:0] freq_at_marker,
    output logic [31:0] offset_at_marker,
    output logic        stream_valid,
    output logic        nco_valid,
    output logic [31:0] nco_word
);

  localparam int PERIOD = 8 * CODE_LEN;
  localparam int LOOP_DELAY = 20;
  localparam real TWO_PI = 6.283185307179586;

  rx_cfg_t       rx_cfg;
  cmd_t          rx_cmd;
  sfd_decision_t decision;
  logic          match;
  rxin_stream_t  rxin_stream;
  acq_detect_t   detect;
  acq_stream_t   acq_stream;
  trk_stream_t   trk_stream;
  trk_sym_t      record;
  trk_nco_t      nco;
  trk_result_t   result;

  itc_trk u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_rx_cfg      (rx_cfg),
      .ctl_rx_cmd      (rx_cmd),
      .sfd_trk_decision(decision),
      .sfd_trk_match   (match),
      .rxin_trk_stream (rxin_stream),
      .acq_trk_detect  (detect),
      .acq_trk_stream  (acq_stream),
      .trk_acq_stream  (trk_stream),
      .trk_sfd_sym     (record),
      .trk_rxin_nco    (nco),
      .trk_ctl_result  (result)
  );

  // configuration
  always_comb begin
    rx_cfg                   = '0;
    rx_cfg.code.len          = CODE_LEN_W'(CODE_LEN);
    rx_cfg.cir.peak_tap      = tap_t'(PEAK_TAP);
    rx_cfg.trk.carrier_shift = carrier_shift;
    rx_cfg.trk.rate_ratio    = RATE_RATIO;
    rx_cfg.sts.blocks        = '0;
  end

  // receive front end and commands
  logic        running;
  logic [31:0] cycle;
  tb_t         tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      cycle   <= '0;
      tag     <= tb_t'(40'h12_3456_7800);
    end else begin
      running <= run;
      cycle   <= running ? cycle + 1 : '0;
      tag     <= tag + tb_t'(192);
    end
  end

  always_comb begin
    rx_cmd            = '0;
    rx_cmd.start      = run && !running || restart;
    rxin_stream       = '0;
    rxin_stream.valid = running;
    rxin_stream.tag   = tag;
    detect            = '0;
    detect.valid      = running && cycle == DETECT_CYCLE;
    detect.peak_time  = tag;
  end

  // correlator stand-in
  // The labels of trk_acq_stream come back ACQ_DELAY cycles later, and every lane carries a prompt that turns by
  // turn_step/2^16 of a turn per symbol, so that every carrier update moves the word.
  trk_stream_t        delayed      [ACQ_DELAY];
  logic        [15:0] starts_seen;
  logic               framing_seen;
  tap_t               last_tap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < ACQ_DELAY; d++) delayed[d] <= '0;
    end else begin
      delayed[0] <= rx_cmd.start ? '0 : trk_stream;
      for (int d = 1; d < ACQ_DELAY; d++) delayed[d] <= rx_cmd.start ? '0 : delayed[d-1];
    end
  end

  function automatic corr_t prompt_of(logic [15:0] symbol);
    real angle;
    angle = TWO_PI * real'(symbol * turn_step) / 65536.0;
    prompt_of.i = CORR_W'($rtoi(PROMPT_AMPLITUDE * $cos(angle)));
    prompt_of.q = CORR_W'($rtoi(PROMPT_AMPLITUDE * $sin(angle)));
  endfunction

  logic [15:0] lane_sym     [LANES];
  tap_t        lane_tap     [LANES];
  logic        lane_prompt  [LANES];
  logic [15:0] next_starts;
  logic        next_framing;

  always_comb begin
    trk_stream_t        source;
    logic        [15:0] count;
    logic               seen;
    tap_t               tap;
    source = delayed[ACQ_DELAY-1];
    count  = starts_seen;
    seen   = framing_seen;
    tap    = last_tap;
    for (int k = 0; k < LANES; k++) begin
      if (source.valid && source.lane[k].sym_start) begin
        count = count + 1;
        seen  = 1'b1;
        tap   = '0;
      end else if (source.valid) begin
        tap = tap_t'((int'(tap) + int'(source.lane[k].use_lag)) % PERIOD);
      end
      lane_sym[k] = count - 1;
      lane_tap[k] = tap;
      lane_prompt[k] = source.valid && source.framed && seen && source.lane[k].use_lag
                       && tap == tap_t'(PEAK_TAP);
    end
    next_starts       = count;
    next_framing      = seen;

    acq_stream        = '0;
    acq_stream.valid  = source.valid;
    acq_stream.hold   = source.hold;
    acq_stream.framed = source.framed;
    acq_stream.seeded = source.seeded;
    acq_stream.tag    = source.tag;
    acq_stream.sym    = starts_seen - 1;
    for (int k = 0; k < LANES; k++) begin
      acq_stream.lane[k].use_lag   = source.lane[k].use_lag;
      acq_stream.lane[k].sym_start = source.lane[k].sym_start;
      acq_stream.lane[k].tap       = lane_tap[k];
      acq_stream.lane[k].y         = prompt_of(lane_sym[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_seen  <= '0;
      framing_seen <= 1'b0;
      last_tap     <= '0;
    end else if (rx_cmd.start) begin
      starts_seen  <= '0;
      framing_seen <= 1'b0;
      last_tap     <= '0;
    end else begin
      starts_seen  <= next_starts;
      framing_seen <= next_framing;
      last_tap     <= lane_tap[LANES-1];
    end
  end

  // decisions, +1 outside zero_first to zero_last, and the match with the decision of the last pattern symbol
  logic        pending_valid[DECISION_DELAY];
  logic [15:0] pending_sym  [DECISION_DELAY];
  logic        prompt_found;
  logic [15:0] prompt_sym;

  always_comb begin
    prompt_found = 1'b0;
    prompt_sym   = '0;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (lane_prompt[k]) begin
        prompt_found = 1'b1;
        prompt_sym   = lane_sym[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < DECISION_DELAY; d++) begin
        pending_valid[d] <= 1'b0;
        pending_sym[d]   <= '0;
      end
    end else begin
      pending_valid[0] <= prompt_found && !rx_cmd.start;
      pending_sym[0]   <= prompt_sym;
      for (int d = 1; d < DECISION_DELAY; d++) begin
        pending_valid[d] <= pending_valid[d-1] && !rx_cmd.start;
        pending_sym[d]   <= pending_sym[d-1];
      end
    end
  end

  always_comb begin
    decision          = '0;
    decision.valid    = pending_valid[DECISION_DELAY-1];
    decision.sym      = pending_sym[DECISION_DELAY-1];
    decision.decision = decision.sym >= zero_first && decision.sym <= zero_last ? TERN_ZERO : TERN_PLUS;
    match             = decision.valid && decision.sym == marker_sym - 1;
  end

  assign stream_valid = trk_stream.valid;
  assign nco_valid    = nco.valid;
  assign nco_word     = nco.freq;

  // monitors
  logic        matched;
  logic [31:0] frozen_from;
  logic [31:0] last_freq;
  logic [31:0] last_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matched              <= 1'b0;
      frozen_from          <= '1;
      last_freq            <= '0;
      last_offset          <= '0;
      freq_changes_before  <= '0;
      freq_changes_after   <= '0;
      offset_changes_after <= '0;
      decisions_past_limit <= '0;
      last_record_sym      <= '0;
      freq_at_marker       <= '0;
      offset_at_marker     <= '0;
      done                 <= 1'b0;
    end else begin
      last_freq   <= nco.freq;
      last_offset <= result.clock_offset;
      if (match) begin
        matched     <= 1'b1;
        frozen_from <= cycle + LOOP_DELAY + 1;
      end
      if (cycle == frozen_from) begin
        freq_at_marker   <= nco.freq;
        offset_at_marker <= result.clock_offset;
      end
      if (nco.valid && nco.freq != last_freq) begin
        if (cycle > frozen_from) freq_changes_after <= freq_changes_after + 1;
        else freq_changes_before <= freq_changes_before + 1;
      end
      if (cycle > frozen_from && result.clock_offset != last_offset) begin
        offset_changes_after <= offset_changes_after + 1;
      end
      if (matched && decision.valid && 16'(decision.sym - marker_sym) >= 16'h8000) begin
        decisions_past_limit <= decisions_past_limit + 1;
      end
      if (record.valid) last_record_sym <= record.sym;
      if (decision.valid && decision.sym == stop_sym) done <= 1'b1;
    end
  end

endmodule
