module itc_trk_farrow
  import itc_pkg::*;
(
    input logic clk,

    input  logic                      pipe_en,
    input  rxs_smp_t  [          3:0] window,
    input  logic      [MU_FRAC_W-1:0] frac,
    output corr_smp_t                 smp_s6
);

  localparam int unsigned COEF_W = RXS_W + 4;
  localparam int unsigned V2_W = COEF_W + 5;
  localparam int unsigned V1_W = V2_W + 1;
  localparam int unsigned F_W = MU_FRAC_W + 1;
  localparam int unsigned P3_W = COEF_W + F_W;
  localparam int unsigned P2_W = V2_W + F_W;
  localparam int unsigned P1_W = V1_W + F_W;
  localparam int unsigned SCALE_W = 13;
  localparam int unsigned P0_W = V1_W + SCALE_W;
  localparam int unsigned W_W = P0_W - 8;
  localparam logic signed [SCALE_W-1:0] SCALE = 13'sd2731;
  localparam logic signed [W_W-1:0] OUT_MAX = W_W'(63);
  localparam logic signed [W_W-1:0] OUT_MIN = -W_W'(64);

  typedef logic signed [COEF_W-1:0] coef_t;

  typedef struct packed {
    coef_t c1;
    coef_t c2;
    coef_t c3;
    coef_t x0;
  } coef_set_t;

  coef_set_t              coef_i;
  coef_set_t              coef_q;
  coef_set_t              coef_i_s1;
  coef_set_t              coef_q_s1;
  logic        [ F_W-1:0] frac_s1;
  logic        [ F_W-1:0] frac_s2;
  logic        [ F_W-1:0] frac_s3;
  logic signed [P3_W-1:0] p3_i_s2;
  logic signed [P3_W-1:0] p3_q_s2;
  coef_t       [     2:0] keep_i_s2;
  coef_t       [     2:0] keep_q_s2;
  logic signed [V2_W-1:0] v2_i;
  logic signed [V2_W-1:0] v2_q;
  logic signed [P2_W-1:0] p2_i_s3;
  logic signed [P2_W-1:0] p2_q_s3;
  coef_t       [     1:0] keep_i_s3;
  coef_t       [     1:0] keep_q_s3;
  logic signed [V1_W-1:0] v1_i;
  logic signed [V1_W-1:0] v1_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the 14 fraction bits of the last product are dropped
  logic signed [P1_W-1:0] p1_i_s4;
  logic signed [P1_W-1:0] p1_q_s4;
  // the 10 fraction bits of the scaled correction are dropped
  logic signed [P0_W-1:0] p0_i_s5;
  logic signed [P0_W-1:0] p0_q_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  coef_t                  x0_i_s4;
  coef_t                  x0_q_s4;
  coef_t                  x0_i_s5;
  coef_t                  x0_q_s5;
  logic signed [ W_W-1:0] w_i;
  logic signed [ W_W-1:0] w_q;

  // polynomial coefficients, six times the lagrange ones
  function automatic coef_set_t coefficients(
      input logic signed [RXS_W-1:0] xm1, input logic signed [RXS_W-1:0] x0,
      input logic signed [RXS_W-1:0] x1, input logic signed [RXS_W-1:0] x2);
    coef_set_t c;
    coef_t a;
    coef_t b;
    coef_t d;
    coef_t e;
    a = coef_t'(xm1);
    b = coef_t'(x0);
    d = coef_t'(x1);
    e = coef_t'(x2);
    c.c1 = (d <<< 2) + (d <<< 1) - (a <<< 1) - (b <<< 1) - b - e;
    c.c2 = (a <<< 1) + a + (d <<< 1) + d - (b <<< 2) - (b <<< 1);
    c.c3 = (b <<< 1) + b + e - a - (d <<< 1) - d;
    c.x0 = b;
    return c;
  endfunction

  assign coef_i = coefficients(window[0].i, window[1].i, window[2].i, window[3].i);
  assign coef_q = coefficients(window[0].q, window[1].q, window[2].q, window[3].q);

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      coef_i_s1 <= coef_i;
      coef_q_s1 <= coef_q;
      frac_s1   <= {1'b0, frac};
    end
  end

  // c3 * f
  always_ff @(posedge clk) begin
    if (pipe_en) begin
      p3_i_s2   <= coef_i_s1.c3 * $signed(frac_s1);
      p3_q_s2   <= coef_q_s1.c3 * $signed(frac_s1);
      keep_i_s2 <= {coef_i_s1.c1, coef_i_s1.c2, coef_i_s1.x0};
      keep_q_s2 <= {coef_q_s1.c1, coef_q_s1.c2, coef_q_s1.x0};
      frac_s2   <= frac_s1;
    end
  end

  // (16 c2 + c3 f / 2^10) * f
  assign v2_i = (V2_W'(keep_i_s2[1]) <<< 4) + V2_W'(p3_i_s2 >>> 10);
  assign v2_q = (V2_W'(keep_q_s2[1]) <<< 4) + V2_W'(p3_q_s2 >>> 10);

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      p2_i_s3   <= v2_i * $signed(frac_s2);
      p2_q_s3   <= v2_q * $signed(frac_s2);
      keep_i_s3 <= {keep_i_s2[2], keep_i_s2[0]};
      keep_q_s3 <= {keep_q_s2[2], keep_q_s2[0]};
      frac_s3   <= frac_s2;
    end
  end

  // (16 c1 + v2 f / 2^14) * f
  assign v1_i = (V1_W'(keep_i_s3[1]) <<< 4) + V1_W'(p2_i_s3 >>> MU_FRAC_W);
  assign v1_q = (V1_W'(keep_q_s3[1]) <<< 4) + V1_W'(p2_q_s3 >>> MU_FRAC_W);

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      p1_i_s4 <= v1_i * $signed(frac_s3);
      p1_q_s4 <= v1_q * $signed(frac_s3);
      x0_i_s4 <= keep_i_s3[0];
      x0_q_s4 <= keep_q_s3[0];
    end
  end

  // v0 * 256 / 96
  always_ff @(posedge clk) begin
    if (pipe_en) begin
      p0_i_s5 <= V1_W'(p1_i_s4 >>> MU_FRAC_W) * SCALE;
      p0_q_s5 <= V1_W'(p1_q_s4 >>> MU_FRAC_W) * SCALE;
      x0_i_s5 <= x0_i_s4;
      x0_q_s5 <= x0_q_s4;
    end
  end

  // round to the sample step and saturate
  assign w_i = ((W_W'(x0_i_s5) <<< 8) + W_W'(p0_i_s5 >>> 10) + W_W'(128)) >>> 8;
  assign w_q = ((W_W'(x0_q_s5) <<< 8) + W_W'(p0_q_s5 >>> 10) + W_W'(128)) >>> 8;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      smp_s6.i <= saturate(w_i);
      smp_s6.q <= saturate(w_q);
    end
  end

  function automatic logic signed [CORR_IN_W-1:0] saturate(input logic signed [W_W-1:0] x);
    if (x > OUT_MAX) begin
      return CORR_IN_W'(OUT_MAX);
    end else if (x < OUT_MIN) begin
      return CORR_IN_W'(OUT_MIN);
    end
    return CORR_IN_W'(x);
  endfunction

endmodule
