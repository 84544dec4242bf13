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
    output logic signed [ANGLE_W-1:0] angle,

    input  logic                         delay_restart,
    input  logic                         delay_clear,
    input  logic                         delay_advance,
    input  logic                         delay_update,
    input  logic        [    LANE_W-1:0] delay_update_lane,
    input  logic                         delay_load,
    input  logic signed [    RATE_W-1:0] delay_load_rate,
    input  logic signed [    RATE_W-1:0] delay_load_step,
    output logic signed [           1:0] delay_slip,
    output logic        [LANES*MU_W-1:0] delay_lane_mu,
    output mu_t                          delay_update_mu,
    output logic signed [    RATE_W-1:0] delay_rate,
    output logic                         delay_seed_taken
);

  mu_t       [LANES-1:0] lane_mu;

  rxs_smp_t  [      3:0] window;
  corr_smp_t             smp;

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

  itc_trk_delay u_delay (
      .clk              (clk),
      .rst_n            (rst_n),
      .restart          (delay_restart),
      .clear            (delay_clear),
      .advance          (delay_advance),
      .frame_update     (delay_update),
      .frame_update_lane(delay_update_lane),
      .loop_load        (delay_load),
      .loop_load_seed   (1'b0),
      .loop_rate        (delay_load_rate),
      .loop_step        (delay_load_step),
      .update_slip      (delay_slip),
      .lane_mu          (lane_mu),
      .update_mu        (delay_update_mu),
      .delay_rate       (delay_rate),
      .seed_taken       (delay_seed_taken)
  );

  assign delay_lane_mu = lane_mu;

endmodule
