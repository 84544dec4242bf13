module itc_trk_unit_tb
  import itc_pkg::*;
  import itc_trk_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        pipe_en,
    input  logic        [  4*RXS_W-1:0] window_i,
    input  logic        [  4*RXS_W-1:0] window_q,
    input  logic        [MU_FRAC_W-1:0] frac,
    output logic signed [CORR_IN_W-1:0] smp_i,
    output logic signed [CORR_IN_W-1:0] smp_q,

    input  logic                      vector_valid,
    input  logic signed [       14:0] vector_x,
    input  logic signed [       14:0] vector_y,
    output logic                      angle_valid,
    output logic signed [ANGLE_W-1:0] angle
);

  rxs_smp_t  [3:0] window;
  corr_smp_t       smp;

  always_comb begin
    for (int d = 0; d < 4; d++) begin
      window[d].i = window_i[d*RXS_W+:RXS_W];
      window[d].q = window_q[d*RXS_W+:RXS_W];
    end
  end

  itc_trk_farrow u_farrow (
      .clk    (clk),
      .pipe_en(pipe_en),
      .window (window),
      .frac   (frac),
      .smp_s6 (smp)
  );

  assign smp_i = smp.i;
  assign smp_q = smp.q;

  itc_trk_cordic #(
      .IN_W(15)
  ) u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .vector_valid(vector_valid),
      .vector_x    (vector_x),
      .vector_y    (vector_y),
      .angle_valid (angle_valid),
      .angle       (angle)
  );

endmodule
