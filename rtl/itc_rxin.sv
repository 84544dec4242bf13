module itc_rxin
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        adc_valid,
    input logic [LANES-1:0][ADC_W-1:0] adc_i,
    input logic [LANES-1:0][ADC_W-1:0] adc_q,

    input tb_t     ctl_unit_tb,
    /* verilator lint_off UNUSEDSIGNAL */
    // only some fields are read
    input rx_cfg_t ctl_rx_cfg,
    input cmd_t    ctl_rx_cmd,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [GAIN_W-1:0] agc_gain,
    output logic              agc_gain_update,
    input  logic              agc_gain_settled,

    input trk_nco_t trk_rxin_nco,
    input logic     cir_rxin_lock,

    output rxin_stream_t rxin_trk_stream,
    output rxin_status_t rxin_ctl_status,
    output logic         rxin_ctl_gap
);

  localparam int unsigned DC_FRAC_W = 16;
  localparam int unsigned DC_W = ADC_W + DC_FRAC_W;
  localparam int unsigned SUM_W = ADC_W + $clog2(LANES);
  localparam int unsigned DC_ERROR_W = SUM_W + DC_FRAC_W + 1;
  localparam int unsigned XD_W = RXS_W;
  localparam int unsigned XD_SHIFT = DC_FRAC_W - 1;
  localparam int unsigned TRIG_W = 9;
  localparam int unsigned PRODUCT_W = XD_W + TRIG_W - 1;
  localparam int unsigned ROT_W = PRODUCT_W + 1;
  localparam int unsigned ROT_SHIFT = TRIG_W - 2;
  localparam int unsigned LAST_STAGE = 5;
  localparam logic [ADC_W-1:0] ADC_LOW = {1'b1, {(ADC_W - 1) {1'b0}}};
  localparam logic [ADC_W-1:0] ADC_HIGH = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic [SAT_CNT_W-1:0] SAT_COUNT_MAX = '1;
  localparam logic signed [ROT_W-1:0] ROT_ROUND = ROT_W'(1) <<< (ROT_SHIFT - 1);
  localparam logic signed [ROT_W-ROT_SHIFT-1:0] RXS_MAX = (ROT_W - ROT_SHIFT)'(
      (1 << (RXS_W - 1)) - 1);
  localparam logic signed [ROT_W-ROT_SHIFT-1:0] RXS_MIN = -(ROT_W - ROT_SHIFT)'(1 << (RXS_W - 1));

  typedef struct packed {
    logic signed [XD_W-1:0] i;
    logic signed [XD_W-1:0] q;
  } xd_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] ii;
    logic signed [PRODUCT_W-1:0] qs;
    logic signed [PRODUCT_W-1:0] qc;
    logic signed [PRODUCT_W-1:0] is;
  } product_t;

  logic                                     rx_start;
  logic                                     rx_abort;
  logic                                     running;
  logic                                     frame_s0;
  logic                                     gap_s0;
  logic                                     gap_seen;
  logic                                     hold_s0;

  // flags of stages 1 to 5
  logic        [  LAST_STAGE:1]             run;
  logic        [  LAST_STAGE:1]             valid;
  logic        [  LAST_STAGE:1]             hold;

  logic                                     adc_valid_s0;
  logic        [     LANES-1:0][ ADC_W-1:0] adc_i_s0;
  logic        [     LANES-1:0][ ADC_W-1:0] adc_q_s0;

  tb_t                                      tag_s1;
  tb_t                                      tag_s2;
  tb_t                                      tag_s3;
  tb_t                                      tag_s4;
  tb_t                                      tag_s5;
  logic        [     LANES-1:0][ ADC_W-1:0] adc_i_s1;
  logic        [     LANES-1:0][ ADC_W-1:0] adc_q_s1;
  logic signed [     SUM_W-1:0]             sum_i_s1;
  logic signed [     SUM_W-1:0]             sum_q_s1;
  logic        [     LANES-1:0]             saturated_s1;

  logic signed [      DC_W-1:0]             dc_i;
  logic signed [      DC_W-1:0]             dc_q;
  logic                                     dc_update;
  logic        [           3:0]             dc_shift;

  xd_t         [     LANES-1:0]             xd_s2;
  xd_t         [     LANES-1:0]             xd_s3;
  xd_t         [     LANES-1:0]             xd_s4;
  product_t    [     LANES-1:0]             product_s5;
  logic        [     NCO_W-1:0]             phase_s4;
  logic        [NCO_TURN_W-1:0]             turns_s4;
  logic        [     NCO_W-1:0]             freq_s4;
  logic        [NCO_TURN_W-1:0]             turns_s5;
  logic        [     NCO_W-1:0]             freq_s5;
  logic        [NCO_TURN_W-1:0]             turns_s6;
  logic        [     NCO_W-1:0]             freq_s6;
  logic        [     NCO_W-1:0]             phase_s5;
  logic signed [     LANES-1:0][TRIG_W-1:0] cos_s4;
  logic signed [     LANES-1:0][TRIG_W-1:0] sin_s4;
  rxs_smp_t    [     LANES-1:0]             rotated;
  logic                                     valid_s6;
  logic                                     hold_s6;
  tb_t                                      tag_s6;
  logic        [     NCO_W-1:0]             phase_s6;
  rxs_smp_t    [     LANES-1:0]             smp_s6;

  logic        [ SAT_CNT_W-1:0]             sat_count;
  logic        [           1:0]             sat_lanes;

  assign rx_start = ctl_rx_cmd.start && !ctl_rx_cmd.abort;
  assign rx_abort = ctl_rx_cmd.abort;

  // receive window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (rx_start || rx_abort) begin
      running <= rx_start;
    end
  end

  assign frame_s0 = rx_start || (running && !rx_abort);

  // stage 0: ingest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_valid_s0 <= 1'b0;
    end else if (adc_valid || adc_valid_s0) begin
      adc_valid_s0 <= adc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adc_valid) begin
      adc_i_s0 <= adc_i;
      adc_q_s0 <= adc_q;
    end
  end

  // adc gap
  assign gap_s0 = frame_s0 && !adc_valid_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_seen     <= 1'b0;
      rxin_ctl_gap <= 1'b0;
    end else begin
      if (rx_start || gap_s0) begin
        gap_seen <= gap_s0 || (gap_seen && !rx_start);
      end
      if (rxin_ctl_gap || gap_s0) begin
        rxin_ctl_gap <= gap_s0 && !(gap_seen && !rx_start);
      end
    end
  end

  // stage flags, flushed by start and abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run   <= '0;
      valid <= '0;
      hold  <= '0;
    end else begin
      run[1]   <= frame_s0;
      valid[1] <= frame_s0 && adc_valid_s0;
      hold[1]  <= frame_s0 && hold_s0;
      for (int j = 2; j <= LAST_STAGE; j++) begin
        run[j]   <= run[j-1] && !ctl_rx_cmd.start && !rx_abort;
        valid[j] <= valid[j-1] && !ctl_rx_cmd.start && !rx_abort;
        hold[j]  <= hold[j-1];
      end
    end
  end

  // gain loop
  itc_rxin_agc u_agc (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_enable      (ctl_rx_cfg.rxin.agc_enable),
      .cfg_gain_init   (ctl_rx_cfg.rxin.gain_init),
      .cfg_window_log2 (ctl_rx_cfg.rxin.window_log2),
      .cfg_power_high  (ctl_rx_cfg.rxin.power_high),
      .cfg_power_low   (ctl_rx_cfg.rxin.power_low),
      .start           (rx_start),
      .abort           (rx_abort),
      .lock            (cir_rxin_lock),
      .adc_i_s0        (adc_i_s0),
      .adc_q_s0        (adc_q_s0),
      .agc_gain        (agc_gain),
      .agc_gain_update (agc_gain_update),
      .agc_gain_settled(agc_gain_settled),
      .hold_s0         (hold_s0)
  );

  // stage 1: raw samples, dc sums, saturation flags
  always_ff @(posedge clk) begin
    if (frame_s0) begin
      tag_s1 <= ctl_unit_tb;
      adc_i_s1 <= adc_i_s0;
      adc_q_s1 <= adc_q_s0;
      sum_i_s1 <= SUM_W'($signed(
          adc_i_s0[0]
      )) + SUM_W'($signed(
          adc_i_s0[1]
      )) + SUM_W'($signed(
          adc_i_s0[2]
      ));
      sum_q_s1 <= SUM_W'($signed(
          adc_q_s0[0]
      )) + SUM_W'($signed(
          adc_q_s0[1]
      )) + SUM_W'($signed(
          adc_q_s0[2]
      ));
      for (int k = 0; k < LANES; k++) begin
        saturated_s1[k] <= adc_valid_s0 && (adc_i_s0[k] == ADC_LOW || adc_i_s0[k] == ADC_HIGH
            || adc_q_s0[k] == ADC_LOW || adc_q_s0[k] == ADC_HIGH);
      end
    end
  end

  // saturation count
  assign sat_lanes = 2'(saturated_s1[0]) + 2'(saturated_s1[1]) + 2'(saturated_s1[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count <= '0;
    end else if (rx_start) begin
      sat_count <= '0;
    end else if (run[1] && sat_lanes != '0) begin
      sat_count <= sat_count > SAT_COUNT_MAX - SAT_CNT_W'(sat_lanes)
          ? SAT_COUNT_MAX : sat_count + SAT_CNT_W'(sat_lanes);
    end
  end

  // dc tracking
  assign dc_shift  = ctl_rx_cfg.rxin.dc_shift;
  assign dc_update = valid[1] && !hold[1] && !cir_rxin_lock && dc_shift != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_i <= '0;
      dc_q <= '0;
    end else if (rx_start) begin
      dc_i <= '0;
      dc_q <= '0;
    end else if (dc_update) begin
      dc_i <= dc_next(sum_i_s1, dc_i, dc_shift);
      dc_q <= dc_next(sum_q_s1, dc_q, dc_shift);
    end
  end

  // the step can exceed the estimate's width, but the updated estimate cannot
  function automatic logic signed [DC_W-1:0] dc_next(input logic signed [SUM_W-1:0] sum,
                                                     input logic signed [DC_W-1:0] dc,
                                                     input logic [3:0] shift);
    logic signed [DC_ERROR_W-1:0] error;
    logic [4:0] loop_shift;
    loop_shift = 5'(shift) + 5'd1;
    error = DC_ERROR_W'($signed({sum, DC_FRAC_W'(0)})) - DC_ERROR_W'(dc) - (DC_ERROR_W'(dc) <<< 1);
    return DC_W'(DC_ERROR_W'(dc) + (error >>> loop_shift));
  endfunction

  // stage 2: dc-corrected samples in half adc steps
  always_ff @(posedge clk) begin
    if (run[1]) begin
      tag_s2 <= tag_s1;
      for (int k = 0; k < LANES; k++) begin
        xd_s2[k].i <= dc_correct(adc_i_s1[k], dc_i);
        xd_s2[k].q <= dc_correct(adc_q_s1[k], dc_q);
      end
    end
  end

  function automatic logic signed [XD_W-1:0] dc_correct(input logic [ADC_W-1:0] sample,
                                                        input logic signed [DC_W-1:0] dc);
    logic signed [DC_W:0] corrected;
    corrected = (DC_W + 1)'($signed({sample, DC_FRAC_W'(0)})) - (DC_W + 1)'(dc) +
        (DC_W + 1)'(1 << (XD_SHIFT - 1));
    return XD_W'(corrected >>> XD_SHIFT);
  endfunction

  // carrier nco, stages 2 to 4
  itc_rxin_nco #(
      .TRIG_W(TRIG_W)
  ) u_nco (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_freq    (ctl_rx_cfg.rxin.nco_freq),
      .trk_rxin_nco(trk_rxin_nco),
      .start       (rx_start),
      .tag_low_s0  (ctl_unit_tb[NCO_W+UNIT_SHIFT-1:0]),
      .run_s0      (frame_s0),
      .run_s1      (run[1]),
      .run_s2      (run[2]),
      .run_s3      (run[3]),
      .phase_s4    (phase_s4),
      .turns_s4    (turns_s4),
      .freq_s4     (freq_s4),
      .cos_s4      (cos_s4),
      .sin_s4      (sin_s4)
  );

  always_ff @(posedge clk) begin
    if (run[2]) begin
      tag_s3 <= tag_s2;
      xd_s3  <= xd_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (run[3]) begin
      tag_s4 <= tag_s3;
      xd_s4  <= xd_s3;
    end
  end

  // stage 5: derotation products
  always_ff @(posedge clk) begin
    if (run[4]) begin
      tag_s5   <= tag_s4;
      phase_s5 <= phase_s4;
      turns_s5 <= turns_s4;
      freq_s5  <= freq_s4;
      for (int k = 0; k < LANES; k++) begin
        product_s5[k].ii <= xd_s4[k].i * $signed(cos_s4[k]);
        product_s5[k].qs <= xd_s4[k].q * $signed(sin_s4[k]);
        product_s5[k].qc <= xd_s4[k].q * $signed(cos_s4[k]);
        product_s5[k].is <= xd_s4[k].i * $signed(sin_s4[k]);
      end
    end
  end

  // stage 6: round, saturate, output
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      rotated[k].i = rotate_round(ROT_W'(product_s5[k].ii) + ROT_W'(product_s5[k].qs));
      rotated[k].q = rotate_round(ROT_W'(product_s5[k].qc) - ROT_W'(product_s5[k].is));
    end
  end

  function automatic logic signed [RXS_W-1:0] rotate_round(input logic signed [ROT_W-1:0] sum);
    logic signed [ROT_W-ROT_SHIFT-1:0] scaled;
    scaled = (ROT_W - ROT_SHIFT)'((sum + ROT_ROUND) >>> ROT_SHIFT);
    if (scaled > RXS_MAX) begin
      return RXS_W'(RXS_MAX);
    end else if (scaled < RXS_MIN) begin
      return RXS_W'(RXS_MIN);
    end
    return RXS_W'(scaled);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      hold_s6  <= 1'b0;
    end else if (valid_s6 || valid[LAST_STAGE]) begin
      valid_s6 <= valid[LAST_STAGE] && !ctl_rx_cmd.start && !rx_abort;
      hold_s6  <= hold[LAST_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (run[LAST_STAGE]) begin
      tag_s6   <= tag_s5;
      phase_s6 <= phase_s5;
      turns_s6 <= turns_s5;
      freq_s6  <= freq_s5;
      smp_s6   <= rotated;
    end
  end

  assign rxin_trk_stream.valid     = valid_s6;
  assign rxin_trk_stream.hold      = hold_s6;
  assign rxin_trk_stream.tag       = tag_s6;
  assign rxin_trk_stream.nco_phase = phase_s6;
  assign rxin_trk_stream.nco_turns = turns_s6;
  assign rxin_trk_stream.nco_freq  = freq_s6;
  assign rxin_trk_stream.smp       = smp_s6;

  // status
  assign rxin_ctl_status.gain      = agc_gain;
  assign rxin_ctl_status.sat_count = sat_count;
  assign rxin_ctl_status.adc_gap   = gap_seen;

endmodule
