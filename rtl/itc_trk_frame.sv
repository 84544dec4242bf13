module itc_trk_frame
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic                  abort,
    input logic [CODE_LEN_W-1:0] code_len,
    input tap_t                  peak_tap,

    /* verilator lint_off UNUSEDSIGNAL */
    // the distance to the peak needs the low tag bits only, and only the framing
    // labels and taps of the correlator output are watched
    input acq_detect_t acq_trk_detect,
    input tb_t         tag_in,
    input acq_stream_t acq_trk_stream,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic signed [1:0] lead_slip,

    output logic              frame_start,
    output logic [LANE_W-1:0] frame_lane,
    output logic              frame_framed,
    output logic              frame_lead,
    output logic [LANE_W-1:0] frame_lead_lane,
    output logic              frame_drop,
    output logic [LANE_W-1:0] frame_drop_lane,
    output logic              frame_skip,
    output logic              frame_update,
    output sym_t              frame_update_sym,
    output logic              frame_update_new,
    output logic              frame_prompts_ready
);

  localparam int unsigned ALIGN_STEPS = 12;
  localparam int unsigned ALIGN_CYCLES = ALIGN_STEPS + 2;
  localparam int unsigned STEP_W = $clog2(ALIGN_STEPS);
  localparam int unsigned DELTA_W = 17;
  localparam int unsigned SPAN_W = DELTA_W + UNIT_SHIFT;
  localparam int unsigned BIAS_SHIFT = ALIGN_STEPS - 1;
  localparam int unsigned REMAINDER_W = TAP_W + ALIGN_STEPS;
  localparam int unsigned TO_START_W = TAP_W + 1;
  localparam int unsigned PROMPT_COUNT_W = 2;
  localparam logic [PROMPT_COUNT_W-1:0] SEED_PROMPTS = 2'd2;
  localparam logic [REMAINDER_W-1:0] REFERENCE_LEAD = REMAINDER_W'(LANES * ALIGN_CYCLES);

  typedef struct packed {
    logic start;
    logic [LANE_W-1:0] lane;
    logic [TO_START_W-1:0] next;
  } placement_t;

  typedef enum logic [2:0] {
    FRAME_IDLE   = 3'd0,
    FRAME_WAIT   = 3'd1,
    FRAME_DIST   = 3'd2,
    FRAME_LOAD   = 3'd3,
    FRAME_DIVIDE = 3'd4,
    FRAME_RUN    = 3'd5
  } frame_state_e;

  frame_state_e                      state;
  frame_state_e                      state_next;

  tap_t                              symbol_len;
  logic         [        SPAN_W-1:0] base_full;
  logic         [        SPAN_W-1:0] base;
  logic signed  [       DELTA_W-1:0] delta;
  /* verilator lint_off UNUSEDSIGNAL */
  // sub-sample bits of the distance are dropped
  logic         [        SPAN_W-1:0] span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [   REMAINDER_W-1:0] remainder;
  logic         [   REMAINDER_W-1:0] divisor;
  logic         [   REMAINDER_W-1:0] remainder_next;
  logic         [        STEP_W-1:0] step;
  logic                              peak_zero;
  logic         [    TO_START_W-1:0] to_start;
  logic         [    TO_START_W-1:0] to_lead;
  logic         [    TO_START_W-1:0] to_start_next;
  logic         [    TO_START_W-1:0] to_lead_next;
  logic         [    TO_START_W-1:0] lead_wrap;
  logic                              lead_sample;
  logic                              lead_early;
  logic                              lead_late;
  logic                              frame_run;
  logic                              late_carry;
  logic                              late_point;
  logic                              update_point;
  logic                              update_carry;
  logic                              early_carry;
  logic                              point_valid;
  logic         [        LANE_W-1:0] point_lane;
  logic signed  [               1:0] point_slip;
  placement_t                        place_none;
  placement_t                        place_early;
  placement_t                        place_late;
  placement_t                        placement;
  logic         [        LANE_W-1:0] update_lane;
  logic                              update_early;
  logic                              symbol_start;

  sym_t                              sym_count;
  logic                              framed;
  logic                              seed_ready;

  logic                              acq_in_frame;
  logic         [         LANES-1:0] acq_lane_in_frame;
  logic         [         LANES-1:0] acq_prompt;
  logic         [PROMPT_COUNT_W-1:0] prompt_count;

  assign symbol_len = tap_t'(code_len) << $clog2(CHIP_NS);

  // a slip before the start moves the start, one at or after it lengthens the new symbol
  function automatic placement_t place(input logic [TO_START_W-1:0] count, input tap_t length,
                                       input logic valid, input logic [LANE_W-1:0] lane,
                                       input logic signed [1:0] slip);
    logic ahead;
    logic [TO_START_W-1:0] slipped;
    placement_t result;
    ahead = valid && TO_START_W'(lane) < count;
    slipped = ahead ? count - TO_START_W'(slip) : count;
    result.start = slipped < TO_START_W'(LANES);
    result.lane = LANE_W'(slipped);
    result.next = slipped - TO_START_W'(LANES);
    if (result.start) begin
      result.next = result.next + TO_START_W'(length);
      if (valid && !ahead) begin
        result.next = result.next - TO_START_W'(slip);
      end
    end
    return result;
  endfunction

  // alignment to the detected peak
  always_comb begin
    state_next = state;
    unique case (state)
      FRAME_WAIT: begin
        if (acq_trk_detect.valid) begin
          state_next = FRAME_DIST;
        end
      end
      FRAME_DIST: state_next = FRAME_LOAD;
      FRAME_LOAD: state_next = FRAME_DIVIDE;
      FRAME_DIVIDE: begin
        if (step == '0) begin
          state_next = FRAME_RUN;
        end
      end
      default: begin
      end
    endcase
    if (start) begin
      state_next = FRAME_WAIT;
    end
    if (abort) begin
      state_next = FRAME_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FRAME_IDLE;
    end else if (state_next != state) begin
      state <= state_next;
    end
  end

  assign base_full = acq_trk_detect.peak_time[SPAN_W-1:0] - (SPAN_W'(peak_tap) << UNIT_SHIFT);

  always_ff @(posedge clk) begin
    if (state == FRAME_WAIT && acq_trk_detect.valid) begin
      base <= base_full;
    end
  end

  assign span = base - tag_in[SPAN_W-1:0];

  always_ff @(posedge clk) begin
    if (state == FRAME_DIST) begin
      delta <= span[SPAN_W-1:UNIT_SHIFT];
    end
  end

  // remainder of (delta - lead) modulo N, biased positive by N * 2^11
  assign remainder_next = remainder >= divisor ? remainder - divisor : remainder;

  always_ff @(posedge clk) begin
    if (state == FRAME_LOAD) begin
      remainder <= REMAINDER_W'(delta) - REFERENCE_LEAD - REMAINDER_W'(peak_zero)
          + (REMAINDER_W'(symbol_len) << BIAS_SHIFT);
      divisor <= REMAINDER_W'(symbol_len) << BIAS_SHIFT;
    end else if (state == FRAME_DIVIDE) begin
      remainder <= remainder_next;
      divisor   <= divisor >> 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else if (state == FRAME_LOAD || state == FRAME_DIVIDE) begin
      step <= state == FRAME_LOAD ? STEP_W'(ALIGN_STEPS - 1) : step - 1'b1;
    end
  end

  // symbol-start and lead-sample counters, samples from lane 0 to the next one
  assign peak_zero   = peak_tap == '0;
  // the counters of an earlier receive still run in the cycle of a start without an abort
  assign frame_run   = state == FRAME_RUN && !start && !abort;
  assign lead_sample = frame_run && to_lead < TO_START_W'(LANES);
  assign lead_early  = lead_sample && lead_slip > 0;
  assign lead_late   = lead_sample && lead_slip < 0;

  // a late slip decided at lane 2 takes effect at lane 0 of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_carry   <= 1'b0;
      update_carry <= 1'b0;
      early_carry  <= 1'b0;
    end else if (start || abort) begin
      late_carry   <= 1'b0;
      update_carry <= 1'b0;
      early_carry  <= 1'b0;
    end else begin
      late_carry   <= lead_late && to_lead == TO_START_W'(LANES - 1);
      update_carry <= lead_sample && to_lead == TO_START_W'(LANES - 1);
      early_carry  <= lead_early && to_lead == TO_START_W'(LANES - 1);
    end
  end

  assign late_point   = late_carry && !start && !abort;
  assign update_point = update_carry && !start && !abort;

  // slip point, the lead sample when early and the sample after it when late
  always_comb begin
    point_valid = late_point;
    point_lane  = '0;
    point_slip  = -2'sd1;
    if (lead_early) begin
      point_valid = 1'b1;
      point_lane  = LANE_W'(to_lead);
      point_slip  = 2'sd1;
    end else if (lead_late && to_lead < TO_START_W'(LANES - 1)) begin
      point_valid = 1'b1;
      point_lane  = LANE_W'(to_lead) + 1'b1;
    end
  end

  // the start is placed for each outcome of the slip in parallel with the delay arithmetic,
  // so that the slip decision only selects
  assign place_none = place(to_start, symbol_len, late_point, '0, -2'sd1);
  assign place_early = place(to_start, symbol_len, 1'b1, LANE_W'(to_lead), 2'sd1);
  assign place_late = place(
      to_start, symbol_len, to_lead < TO_START_W'(LANES - 1), LANE_W'(to_lead) + 1'b1, -2'sd1
  );

  always_comb begin
    placement = place_none;
    if (lead_early) begin
      placement = place_early;
    end else if (lead_late) begin
      placement = place_late;
    end
  end

  assign symbol_start = frame_run && placement.start;
  assign to_start_next = placement.next;

  assign lead_wrap = to_lead - TO_START_W'(LANES) + TO_START_W'(symbol_len);

  always_comb begin
    to_lead_next = to_lead - TO_START_W'(LANES);
    if (lead_early) begin
      to_lead_next = lead_wrap - 1'b1;
    end else if (lead_late) begin
      to_lead_next = lead_wrap + 1'b1;
    end else if (lead_sample) begin
      to_lead_next = lead_wrap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_start <= '0;
      to_lead  <= '0;
    end else if (state == FRAME_DIVIDE && step == '0) begin
      to_start <= TO_START_W'(remainder_next) + TO_START_W'(peak_zero);
      to_lead  <= peak_zero ? TO_START_W'(remainder_next)
          : TO_START_W'(remainder_next) + TO_START_W'(peak_tap) - 1'b1;
    end else if (state == FRAME_RUN) begin
      to_start <= to_start_next;
      to_lead  <= to_lead_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_count <= '0;
      framed    <= 1'b0;
    end else if (start || abort || symbol_start) begin
      sym_count <= start ? '0 : sym_count + 1'b1;
      framed    <= !start && !abort;
    end
  end

  // the update sample follows the lead, and the start it meets after an early slip is the next
  // symbol
  assign update_lane = update_point ? '0 : LANE_W'(to_lead) + 1'b1;
  assign update_early = update_point ? early_carry : lead_early;

  assign frame_start = symbol_start;
  assign frame_lane = placement.lane;
  assign frame_framed = framed && !start && !abort || symbol_start;
  assign frame_lead = lead_sample;
  assign frame_lead_lane = LANE_W'(to_lead);
  assign frame_drop = point_valid && point_slip < 0;
  assign frame_drop_lane = point_lane;
  assign frame_skip = lead_early && !peak_zero;
  assign frame_update = update_point || lead_sample && to_lead < TO_START_W'(LANES - 1);
  assign frame_update_new = frame_update && symbol_start
      && (frame_lane < update_lane || frame_lane == update_lane && !update_early);
  assign frame_update_sym = frame_update_new ? sym_count : sym_count - 1'b1;

  // prompt lags of symbols 0 and 1 leaving the correlator, for the seeded rule without the carrier
  // loop
  always_comb begin
    logic seen;
    seen = acq_in_frame;
    for (int k = 0; k < LANES; k++) begin
      seen = seen || (acq_trk_stream.valid && acq_trk_stream.framed
          && acq_trk_stream.lane[k].sym_start);
      acq_lane_in_frame[k] = seen;
      acq_prompt[k] = seen && acq_trk_stream.valid && acq_trk_stream.framed
          && acq_trk_stream.lane[k].use_lag && acq_trk_stream.lane[k].tap == peak_tap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_in_frame <= 1'b0;
      prompt_count <= '0;
      seed_ready   <= 1'b0;
    end else if (start || abort) begin
      acq_in_frame <= 1'b0;
      prompt_count <= '0;
      seed_ready   <= 1'b0;
    end else if (state == FRAME_RUN && prompt_count != SEED_PROMPTS) begin
      acq_in_frame <= acq_lane_in_frame[LANES-1];
      prompt_count <= prompt_count + PROMPT_COUNT_W'(acq_prompt != '0);
      seed_ready   <= prompt_count + PROMPT_COUNT_W'(acq_prompt != '0) == SEED_PROMPTS;
    end
  end

  assign frame_prompts_ready = seed_ready;

endmodule
