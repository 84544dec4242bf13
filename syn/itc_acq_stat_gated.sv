// layout harness: the statistic with the correlator clock gate, connected as in itc_acq
module itc_acq_stat_gated
  import itc_pkg::*;
#(
    parameter int unsigned WARM_W  = 18,
    parameter int unsigned SCALE_W = 3
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                pipe_en,
    input  logic                                flush,
    input  acq_cfg_t                            acq_cfg,
    input  acq_stream_t                         corr_s3,
    input  acq_stream_t                         stream_s5,
    input  logic        [ WARM_W-1:0]           warm_lags,
    input  logic        [SCALE_W-1:0]           eps_scale,
    output logic signed [  LANES-1:0][TL_W-1:0] eps_s7,
    output logic                                arm_valid,
    output tb_t                                 arm_time
);

  logic gclk;

  itc_clk_gate u_clk_gate (
      .clk   (clk),
      .enable(pipe_en),
      .gclk  (gclk)
  );

  itc_acq_stat #(
      .WARM_W (WARM_W),
      .SCALE_W(SCALE_W)
  ) u_stat (
      .clk      (clk),
      .gclk     (gclk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .flush    (flush),
      .acq_cfg  (acq_cfg),
      .corr_s3  (corr_s3),
      .stream_s5(stream_s5),
      .warm_lags(warm_lags),
      .eps_scale(eps_scale),
      .eps_s7   (eps_s7),
      .arm_valid(arm_valid),
      .arm_time (arm_time)
  );

endmodule
