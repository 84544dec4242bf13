module itc_acq_tree
  import itc_pkg::*;
(
    input  logic                         gclk,
    input  logic      [CODE_LEN_MAX-1:0] coef_plus,
    input  logic      [CODE_LEN_MAX-1:0] coef_minus,
    input  logic      [  CODE_LEN_W-1:0] n_minus,
    input  corr_smp_t [CODE_LEN_MAX-1:0] tap_smp,
    output corr_t                        y_s3
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (CODE_LEN_MAX + GROUP - 1) / GROUP;
  localparam int unsigned SLOTS = GROUPS * GROUP;
  localparam int unsigned HALVES = GROUPS / GROUP;
  localparam int unsigned GROUP_W = CORR_IN_W + $clog2(GROUP);
  localparam int unsigned HALF_W = GROUP_W + $clog2(GROUP);

  typedef logic signed [CORR_IN_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [HALF_W-1:0] half_t;

  term_t       [     SLOTS-1:0] term_i;
  term_t       [     SLOTS-1:0] term_q;
  group_t      [    GROUPS-1:0] group_i;
  group_t      [    GROUPS-1:0] group_q;
  group_t      [    GROUPS-1:0] group_i_s1;
  group_t      [    GROUPS-1:0] group_q_s1;
  logic        [CODE_LEN_W-1:0] n_minus_s1;
  half_t       [    HALVES-1:0] half_i;
  half_t       [    HALVES-1:0] half_q;
  half_t       [    HALVES-1:0] half_i_s2;
  half_t       [    HALVES-1:0] half_q_s2;
  logic        [CODE_LEN_W-1:0] n_minus_s2;
  logic signed [    CORR_W-1:0] sum_i;
  logic signed [    CORR_W-1:0] sum_q;

  // ternary terms: x, ~x (= -x - 1) or zero
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      term_i[s] = '0;
      term_q[s] = '0;
      if (s < CODE_LEN_MAX) begin
        if (coef_plus[s]) begin
          term_i[s] = tap_smp[s].i;
          term_q[s] = tap_smp[s].q;
        end else if (coef_minus[s]) begin
          term_i[s] = ~tap_smp[s].i;
          term_q[s] = ~tap_smp[s].q;
        end
      end
    end
  end

  // stage 1: groups of eight slots
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_i[g] = '0;
      group_q[g] = '0;
      for (int s = 0; s < GROUP; s++) begin
        group_i[g] = group_i[g] + GROUP_W'(term_i[g*GROUP+s]);
        group_q[g] = group_q[g] + GROUP_W'(term_q[g*GROUP+s]);
      end
    end
  end

  always_ff @(posedge gclk) begin
    group_i_s1 <= group_i;
    group_q_s1 <= group_q;
    n_minus_s1 <= n_minus;
  end

  // stage 2: groups of eight group sums
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      half_i[h] = '0;
      half_q[h] = '0;
      for (int g = 0; g < GROUP; g++) begin
        half_i[h] = half_i[h] + HALF_W'(group_i_s1[h*GROUP+g]);
        half_q[h] = half_q[h] + HALF_W'(group_q_s1[h*GROUP+g]);
      end
    end
  end

  always_ff @(posedge gclk) begin
    half_i_s2  <= half_i;
    half_q_s2  <= half_q;
    n_minus_s2 <= n_minus_s1;
  end

  // stage 3: sum and complement correction
  always_comb begin
    sum_i = signed'(CORR_W'(n_minus_s2));
    sum_q = signed'(CORR_W'(n_minus_s2));
    for (int h = 0; h < HALVES; h++) begin
      sum_i = sum_i + CORR_W'(half_i_s2[h]);
      sum_q = sum_q + CORR_W'(half_q_s2[h]);
    end
  end

  always_ff @(posedge gclk) begin
    y_s3.i <= sum_i;
    y_s3.q <= sum_q;
  end

endmodule
