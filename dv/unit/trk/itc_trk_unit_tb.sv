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
    input  logic                         delay_peak_zero,
    input  logic                         delay_lead,
    input  logic        [    LANE_W-1:0] delay_lead_lane,
    input  logic                         delay_load,
    input  logic signed [    RATE_W-1:0] delay_load_rate,
    input  logic signed [    RATE_W-1:0] delay_load_step,
    output logic signed [           1:0] delay_slip,
    output logic        [LANES*MU_W-1:0] delay_lane_mu,
    output mu_t                          delay_update_mu,
    output logic signed [    RATE_W-1:0] delay_rate,
    output logic                         delay_seed_taken,

    input  logic                         frame_cmd_start,
    input  logic                         frame_cmd_abort,
    input  logic        [CODE_LEN_W-1:0] frame_code_len,
    input  tap_t                         frame_peak_tap,
    input  logic                         frame_detect_valid,
    input  tb_t                          frame_peak_time,
    input  tb_t                          frame_tag,
    input  logic                         frame_load,
    input  logic signed [    RATE_W-1:0] frame_load_rate,
    input  logic signed [    RATE_W-1:0] frame_load_step,
    output logic                         frame_start,
    output logic        [    LANE_W-1:0] frame_lane,
    output logic                         frame_lead,
    output logic        [    LANE_W-1:0] frame_lead_lane,
    output logic signed [           1:0] frame_slip,
    output logic                         frame_drop,
    output logic        [    LANE_W-1:0] frame_drop_lane,
    output logic                         frame_skip,
    output logic                         frame_update,
    output sym_t                         frame_update_sym,
    output logic                         frame_update_new,
    output logic        [LANES*MU_W-1:0] frame_lane_mu,
    output mu_t                          frame_record_mu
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
      .clear       (1'b0),
      .vector_valid(vector_valid),
      .vector_x    (vector_x),
      .vector_y    (vector_y),
      .angle_valid (angle_valid),
      .angle       (angle)
  );

  itc_trk_delay u_delay (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (delay_restart),
      .clear          (delay_clear),
      .advance        (delay_advance),
      .peak_zero      (delay_peak_zero),
      .frame_lead     (delay_lead),
      .frame_lead_lane(delay_lead_lane),
      .loop_load      (delay_load),
      .loop_load_seed (1'b0),
      .loop_rate      (delay_load_rate),
      .loop_step      (delay_load_step),
      .lead_slip      (delay_slip),
      .lane_mu        (lane_mu),
      .record_mu      (delay_update_mu),
      .delay_rate     (delay_rate),
      .seed_taken     (delay_seed_taken)
  );

  assign delay_lane_mu = lane_mu;

  // framing with its own delay ramp, as in itc_trk
  logic                    frame_running;
  logic                    frame_clear;
  acq_detect_t             frame_detect;
  mu_t         [LANES-1:0] frame_mu;

  assign frame_clear = frame_cmd_start || frame_cmd_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_running <= 1'b0;
    end else if (frame_clear) begin
      frame_running <= !frame_cmd_abort;
    end
  end

  always_comb begin
    frame_detect           = '0;
    frame_detect.valid     = frame_detect_valid;
    frame_detect.peak_time = frame_peak_time;
  end

  itc_trk_frame u_frame (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (frame_cmd_start && !frame_cmd_abort),
      .abort              (frame_cmd_abort),
      .code_len           (frame_code_len),
      .peak_tap           (frame_peak_tap),
      .acq_trk_detect     (frame_detect),
      .tag_in             (frame_tag),
      .acq_trk_stream     ('0),
      .lead_slip          (frame_slip),
      .frame_start        (frame_start),
      .frame_lane         (frame_lane),
      .frame_framed       (),
      .frame_lead         (frame_lead),
      .frame_lead_lane    (frame_lead_lane),
      .frame_drop         (frame_drop),
      .frame_drop_lane    (frame_drop_lane),
      .frame_skip         (frame_skip),
      .frame_update       (frame_update),
      .frame_update_sym   (frame_update_sym),
      .frame_update_new   (frame_update_new),
      .frame_prompts_ready()
  );

  itc_trk_delay u_frame_delay (
      .clk            (clk),
      .rst_n          (rst_n),
      .restart        (frame_cmd_start && !frame_cmd_abort),
      .clear          (frame_clear),
      .advance        (frame_running || frame_cmd_start),
      .peak_zero      (frame_peak_tap == '0),
      .frame_lead     (frame_lead),
      .frame_lead_lane(frame_lead_lane),
      .loop_load      (frame_load),
      .loop_load_seed (1'b0),
      .loop_rate      (frame_load_rate),
      .loop_step      (frame_load_step),
      .lead_slip      (frame_slip),
      .lane_mu        (frame_mu),
      .record_mu      (frame_record_mu),
      .delay_rate     (),
      .seed_taken     ()
  );

  assign frame_lane_mu = frame_mu;

endmodule
