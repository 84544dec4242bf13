module itc_acq_stat
  import itc_pkg::*;
#(
    parameter int unsigned WARM_W  = 18,
    parameter int unsigned SCALE_W = 3
) (
    input  logic                                clk,
    input  logic                                gclk,
    input  logic                                rst_n,
    input  logic                                pipe_en,
    input  logic                                flush,
    // verilator lint_off UNUSEDSIGNAL
    // only y of the correlator stage and the flags and tag of stage 5 are read
    input  acq_cfg_t                            acq_cfg,
    input  acq_stream_t                         corr_s3,
    input  acq_stream_t                         stream_s5,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ WARM_W-1:0]           warm_lags,
    input  logic        [SCALE_W-1:0]           eps_scale,
    output logic signed [  LANES-1:0][TL_W-1:0] eps_s7,
    output logic                                arm_valid,
    output tb_t                                 arm_time
);

  localparam int unsigned SQUARE_W = 2 * CORR_W - 2;
  localparam int unsigned ENERGY_W = SQUARE_W + 1;
  localparam int unsigned MEAN_SHIFT = 5;
  localparam int unsigned MEAN_W = ENERGY_W + MEAN_SHIFT;
  localparam int unsigned FILL_CYCLES = 1 << MEAN_SHIFT;
  localparam int unsigned FILL_W = MEAN_SHIFT + 1;
  localparam int unsigned KAPPA_W = $bits(acq_cfg.kappa);
  localparam int unsigned KAPPA_FRAC = 6;
  localparam int unsigned PROD_W = MEAN_W + KAPPA_W;
  localparam int unsigned DIFF_W = PROD_W + 1;
  localparam int unsigned EPS_SHIFT = MEAN_SHIFT + KAPPA_FRAC;
  localparam int unsigned SHIFT_W = 5;

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [MEAN_W-1:0] mean_t;
  typedef logic [PROD_W-1:0] prod_t;

  square_t     [ LANES-1:0]           square_i_s4;
  square_t     [ LANES-1:0]           square_q_s4;
  energy_t     [ LANES-1:0]           energy_s5;
  energy_t     [ LANES-1:0]           energy_s6;
  prod_t       [ LANES-1:0]           kappa_mean_s6;
  mean_t       [ LANES-1:0]           mean_q;
  logic        [FILL_W-1:0]           fill_count;
  logic        [WARM_W-1:0]           warm_count;

  logic                               measured_s6;
  logic                               qualified_s5;
  logic                               held_s5;
  logic                               fill_done;
  logic                               arm_now;
  logic        [       1:0]           arm_lane;
  logic signed [ LANES-1:0][TL_W-1:0] eps_next;

  // stage 4: squares
  always_ff @(posedge gclk) begin
    for (int k = 0; k < LANES; k++) begin
      square_i_s4[k] <= SQUARE_W'(corr_s3.lane[k].y.i * corr_s3.lane[k].y.i);
      square_q_s4[k] <= SQUARE_W'(corr_s3.lane[k].y.q * corr_s3.lane[k].y.q);
    end
  end

  // stage 5: lag energy
  always_ff @(posedge gclk) begin
    for (int k = 0; k < LANES; k++) begin
      energy_s5[k] <= ENERGY_W'(square_i_s4[k]) + ENERGY_W'(square_q_s4[k]);
    end
  end

  // stage 6: running mean, warm-up
  assign qualified_s5 = stream_s5.valid & ~stream_s5.hold & ~stream_s5.framed;
  assign held_s5 = stream_s5.valid & stream_s5.hold;
  assign fill_done = fill_count == FILL_W'(FILL_CYCLES);
  assign arm_now = qualified_s5 & fill_done & ~arm_valid
                 & (WARM_W'(warm_count + WARM_W'(LANES - 1)) >= warm_lags);
  assign arm_lane = 2'(warm_lags - warm_count);

  always_ff @(posedge gclk) begin
    for (int k = 0; k < LANES; k++) begin
      energy_s6[k] <= energy_s5[k];
      kappa_mean_s6[k] <= acq_cfg.kappa * mean_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LANES; k++) begin
        mean_q[k] <= '0;
      end
      fill_count  <= '0;
      warm_count  <= '0;
      measured_s6 <= 1'b0;
      arm_valid   <= 1'b0;
      arm_time    <= '0;
    end else if (flush || (pipe_en && held_s5)) begin
      for (int k = 0; k < LANES; k++) begin
        mean_q[k] <= '0;
      end
      fill_count  <= '0;
      warm_count  <= '0;
      measured_s6 <= 1'b0;
      arm_valid   <= 1'b0;
    end else if (pipe_en) begin
      measured_s6 <= qualified_s5 & fill_done;
      if (qualified_s5) begin
        for (int k = 0; k < LANES; k++) begin
          if (fill_done) begin
            mean_q[k] <= mean_q[k] - (mean_q[k] >> MEAN_SHIFT) + MEAN_W'(energy_s5[k]);
          end else begin
            mean_q[k] <= mean_q[k] + MEAN_W'(energy_s5[k]);
          end
        end
        if (!fill_done) begin
          fill_count <= fill_count + 1'b1;
        end
      end
      if (arm_now) begin
        arm_valid <= 1'b1;
        arm_time  <= stream_s5.tag + TB_W'({arm_lane, UNIT_SHIFT'(0)});
      end else if (qualified_s5 && fill_done && !arm_valid) begin
        warm_count <= warm_count + WARM_W'(LANES);
      end
    end
  end

  // stage 7: statistic (2^11 e - kappa M) / 2^(11 + G), rounded down
  // no saturation is needed, because the scale G keeps the statistic inside TL_W bits for every
  // code length
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [DIFF_W-1:0] diff;
      diff = signed'(DIFF_W'({energy_s6[k], EPS_SHIFT'(0)})) - signed'(DIFF_W'(kappa_mean_s6[k]));
      eps_next[k] = measured_s6 ? TL_W'(diff >>> (SHIFT_W'(EPS_SHIFT) + SHIFT_W'(eps_scale))) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_s7 <= '0;
    end else if (flush) begin
      eps_s7 <= '0;
    end else if (pipe_en) begin
      eps_s7 <= eps_next;
    end
  end

endmodule
