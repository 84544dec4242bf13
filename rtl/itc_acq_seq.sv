module itc_acq_seq
  import itc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pipe_en,
    input  logic                         flush,
    input  logic                         seq_enable,
    input  logic      [STS_BLOCKS_W-1:0] blocks,
    input  tap_t                         switch_tap,
    input  logic                         late_start,
    input  tap_t                         peak_tap,
    input  tap_t                         sym_taps,
    input  logic      [  CODE_LEN_W-1:0] code_len,
    input  logic      [       LANES-1:0] use_lag_e1,
    input  logic      [       LANES-1:0] sym_start_e1,
    input  logic                         sfd_acq_match,
    input  sts_code_t                    sts_acq_code,
    output logic      [       LANES-1:0] sts_e0,
    output logic      [       LANES-1:0] sts_first_e0,
    output logic      [       LANES-1:0] staged_e0,
    output logic      [CODE_LEN_MAX-1:0] cur_plus,
    output logic      [CODE_LEN_MAX-1:0] cur_minus,
    output logic      [  CODE_LEN_W-1:0] cur_n_minus,
    output logic      [CODE_LEN_MAX-1:0] staged_plus,
    output logic      [CODE_LEN_MAX-1:0] staged_minus,
    output logic      [  CODE_LEN_W-1:0] staged_n_minus,
    output logic                         acq_sts_take
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (CODE_LEN_MAX + GROUP - 1) / GROUP;
  localparam int unsigned PART_W = $clog2(GROUP + 1);

  typedef logic [CODE_LEN_MAX-1:0] code_vec_t;

  typedef enum logic [1:0] {
    SEQ_IDLE = 2'd0,
    SEQ_SEEK = 2'd1,
    SEQ_RUN  = 2'd2,
    SEQ_DONE = 2'd3
  } seq_state_e;

  seq_state_e                                state;
  // verilator lint_off UNUSEDSIGNAL
  // read by the checker only
  logic                                      staged_valid;
  logic       [STS_BLOCKS_W-1:0]             staged_block;
  // verilator lint_on UNUSEDSIGNAL
  logic       [STS_BLOCKS_W-1:0]             block;
  seq_state_e                                state_next;
  logic                                      match_q;
  logic                                      need_start;
  logic                                      need_start_next;
  tap_t                                      lane_tap;
  tap_t                                      lane_tap_next;
  logic       [STS_BLOCKS_W-1:0]             block_next;
  logic                                      take_next;
  logic       [       LANES-1:0]             sts_next;
  logic       [       LANES-1:0]             sts_first_next;
  logic       [       LANES-1:0]             staged_next;

  code_vec_t                                 plus_rev;
  code_vec_t                                 minus_rev;
  logic                                      code_valid_s1;
  logic       [STS_BLOCKS_W-1:0]             code_block_s1;
  code_vec_t                                 code_plus_s1;
  code_vec_t                                 code_minus_s1;
  logic       [      GROUPS-1:0][PART_W-1:0] part_s1;
  logic       [  CODE_LEN_W-1:0]             n_minus_sum;

  // block code staging
  always_comb begin
    for (int s = 0; s < CODE_LEN_MAX; s++) begin
      plus_rev[s]  = ~sts_acq_code.neg[CODE_LEN_MAX-1-s];
      minus_rev[s] = sts_acq_code.neg[CODE_LEN_MAX-1-s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_valid_s1 <= 1'b0;
      staged_valid  <= 1'b0;
    end else begin
      code_valid_s1 <= sts_acq_code.valid;
      staged_valid  <= code_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    code_vec_t minus_slots;
    minus_slots = minus_rev >> (CODE_LEN_W'(CODE_LEN_MAX) - code_len);
    code_block_s1 <= sts_acq_code.block;
    code_plus_s1  <= plus_rev >> (CODE_LEN_W'(CODE_LEN_MAX) - code_len);
    code_minus_s1 <= minus_slots;
    for (int g = 0; g < GROUPS; g++) begin
      logic [PART_W-1:0] count;
      count = '0;
      for (int b = 0; b < GROUP; b++) begin
        if (g * GROUP + b < CODE_LEN_MAX) begin
          count = count + PART_W'(minus_slots[g*GROUP+b]);
        end
      end
      part_s1[g] <= count;
    end
  end

  always_comb begin
    n_minus_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      n_minus_sum = n_minus_sum + CODE_LEN_W'(part_s1[g]);
    end
  end

  always_ff @(posedge clk) begin
    staged_block   <= code_block_s1;
    staged_plus    <= code_plus_s1;
    staged_minus   <= code_minus_s1;
    staged_n_minus <= n_minus_sum;
  end

  // block boundaries, one cycle ahead
  always_comb begin
    tap_t tap;
    logic need;
    logic switched;

    tap = lane_tap;
    need = need_start;
    state_next = state;
    block_next = block;
    take_next = 1'b0;
    switched = 1'b0;

    // at the match the stage is past the prompt lag, so a tap below p has entered the marker symbol
    if (match_q && state == SEQ_IDLE) begin
      state_next = seq_enable ? SEQ_SEEK : SEQ_DONE;
      need = late_start && lane_tap >= peak_tap;
    end

    for (int k = 0; k < LANES; k++) begin
      logic [TAP_W:0] step;
      if (sym_start_e1[k]) begin
        tap  = '0;
        need = 1'b0;
      end
      if ((state_next == SEQ_SEEK || state_next == SEQ_RUN) && !need && tap == switch_tap) begin
        need = 1'b1;
        switched = 1'b1;
        if (state_next == SEQ_SEEK) begin
          state_next = SEQ_RUN;
          block_next = '0;
          take_next  = 1'b1;
        end else if (block_next + 1'b1 == blocks) begin
          state_next = SEQ_DONE;
        end else begin
          block_next = block_next + 1'b1;
          take_next  = 1'b1;
        end
      end
      sts_next[k] = state_next == SEQ_RUN;
      sts_first_next[k] = state_next == SEQ_RUN && block_next == '0;
      staged_next[k] = state_next == SEQ_RUN && switched;
      step = {1'b0, tap} + (TAP_W + 1)'(use_lag_e1[k]);
      tap = step == {1'b0, sym_taps} ? '0 : step[TAP_W-1:0];
    end

    lane_tap_next   = tap;
    need_start_next = need;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= SEQ_IDLE;
      match_q      <= 1'b0;
      need_start   <= 1'b0;
      lane_tap     <= '0;
      block        <= '0;
      sts_e0       <= '0;
      sts_first_e0 <= '0;
      staged_e0    <= '0;
      acq_sts_take <= 1'b0;
    end else if (flush) begin
      state        <= SEQ_IDLE;
      match_q      <= 1'b0;
      need_start   <= 1'b0;
      lane_tap     <= '0;
      block        <= '0;
      sts_e0       <= '0;
      sts_first_e0 <= '0;
      staged_e0    <= '0;
      acq_sts_take <= 1'b0;
    end else if (pipe_en) begin
      state        <= state_next;
      match_q      <= sfd_acq_match;
      need_start   <= need_start_next;
      lane_tap     <= lane_tap_next;
      block        <= block_next;
      sts_e0       <= sts_next;
      sts_first_e0 <= sts_first_next;
      staged_e0    <= staged_next;
      acq_sts_take <= take_next;
    end else begin
      acq_sts_take <= 1'b0;
    end
  end

  // active block code
  always_ff @(posedge clk) begin
    if (acq_sts_take) begin
      cur_plus    <= staged_plus;
      cur_minus   <= staged_minus;
      cur_n_minus <= staged_n_minus;
    end
  end

endmodule
