module itc_dem_comb
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      clear,
    input logic                      active,
    input logic     [CODE_LEN_W-1:0] code_len,
    input logic     [   BURST_W-1:0] burst,
    input logic     [ BURST_MAX-1:0] burst_code,
    input logic     [CHAN_LEN_W-1:0] chan_window,
    input logic     [ PAY_SYM_W-1:0] sym_ns,
    input logic     [PAY_STEP_W-1:0] symbols,
    input dem_tap_t [ CHAN_TAPS-1:0] window,

    /* verilator lint_off UNUSEDSIGNAL */
    // only the samples, the framed flag and the symbol-start labels are used, whatever valid says
    input trk_stream_t trk_dem_stream,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                 arm,
    input logic [DEM_POS_W-1:0] arm_end,

    output dem_pair_t comb_soft_pair
);

  localparam int unsigned TERMS = BURST_MAX;
  localparam int unsigned HIST_SAMPLES = LANES - 1 + CHIP_NS * (TERMS - 1) + 1;
  localparam int unsigned HIST_CYCLES = (HIST_SAMPLES + LANES - 1) / LANES;
  localparam int unsigned TERM_W = CORR_IN_W + 1;
  localparam int unsigned QUAD_W = TERM_W + 2;
  localparam int unsigned DSP_W = TERM_W + 4;
  localparam int unsigned PROD_W = DEM_TAP_W + DSP_W;
  localparam int unsigned LANE_SUM_W = PROD_W + 1;
  localparam int unsigned CYCLE_SUM_W = LANE_SUM_W + 2;
  localparam int unsigned QUADS = TERMS / 4;
  localparam int unsigned N_W = CODE_LEN_W + 3;
  localparam int unsigned REL_LOW_W = CHAN_LEN_W;

  typedef struct packed {
    logic signed [QUAD_W-1:0] i;
    logic signed [QUAD_W-1:0] q;
  } quad_t;

  typedef struct packed {
    logic signed [DSP_W-1:0] i;
    logic signed [DSP_W-1:0] q;
  } dsp_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] ii;
    logic signed [PROD_W-1:0] qq;
    logic signed [PROD_W-1:0] iq;
    logic signed [PROD_W-1:0] qi;
  } prod_t;

  typedef struct packed {
    logic signed [LANE_SUM_W-1:0] i;
    logic signed [LANE_SUM_W-1:0] q;
  } lane_sum_t;

  typedef struct packed {
    logic signed [CYCLE_SUM_W-1:0] i;
    logic signed [CYCLE_SUM_W-1:0] q;
  } cycle_sum_t;

  // burst weights
  logic [TERMS-1:0] weight_use;
  logic [TERMS-1:0] weight_neg;

  // input register and sample history
  corr_smp_t [LANES-1:0] smp_s0;
  logic [LANES-1:0] sym_start_s0;
  corr_smp_t [HIST_CYCLES-1:1][LANES-1:0] history;
  corr_smp_t [HIST_CYCLES-1:0][LANES-1:0] flat;

  // positions
  logic [N_W-1:0] sym_len;
  logic counting;
  logic [DEM_POS_W-1:0] last_pos;
  logic [DEM_POS_W-1:0] next_base;
  logic [LANES-1:0][DEM_POS_W-1:0] lane_pos;
  logic [LANES-1:0] lane_has;

  // despreading
  quad_t [LANES-1:0][QUADS-1:0] quad_s1;
  logic [LANES-1:0][DEM_POS_W-1:0] pos_s1;
  logic [LANES-1:0] has_s1;
  dsp_t [LANES-1:0] dsp_s2;
  logic [LANES-1:0][DEM_POS_W-1:0] pos_s2;
  logic [LANES-1:0] has_s2;

  // half selection
  logic [DEM_POS_W-1:0] end_cur;
  logic half_index;
  logic [PAY_STEP_W-1:0] sym_count;
  logic [PAY_SYM_W-1:0] half0_len;
  logic [PAY_SYM_W-1:0] half1_len;
  logic [CHAN_LEN_W-1:0] window_last;
  logic [LANES-1:0][DEM_POS_W-1:0] rel;
  logic [LANES-1:0] in_window;
  logic [LANES-1:0] at_end;
  logic [LANES-1:0] take;
  logic done_any;
  logic half_open;

  logic take_any;
  logic [LANES-1:0] take_s3;
  logic [LANES-1:0][REL_LOW_W-1:0] rel_s3;
  dsp_t [LANES-1:0] dsp_s3;
  logic done_s3;
  logic half_s3;

  dem_tap_t [LANES-1:0] tap_s4;
  dsp_t [LANES-1:0] dsp_s4;
  logic valid_s4;
  logic done_s4;
  logic half_s4;

  prod_t [LANES-1:0] prod_s5;
  logic valid_s5;
  logic done_s5;
  logic half_s5;

  lane_sum_t [LANES-1:0] lane_s6;
  logic valid_s6;
  logic done_s6;
  logic half_s6;

  cycle_sum_t cycle_s7;
  logic valid_s7;
  logic done_s7;
  logic half_s7;

  dem_z_t acc;
  dem_z_t acc_next;
  dem_z_t half0_z;

  // burst weights, term m takes the sample 8m before the newest
  always_ff @(posedge clk) begin
    if (active || clear) begin
      for (int m = 0; m < TERMS; m++) begin
        weight_use[m] <= BURST_W'(m) < burst;
        weight_neg[m] <= burst_code[4'(burst-BURST_W'(m+1))];
      end
    end
  end

  // the history stops between receives, because no position reaches back across a start
  always_ff @(posedge clk) begin
    if (active || clear) begin
      for (int k = 0; k < LANES; k++) begin
        smp_s0[k] <= trk_dem_stream.lane[k].smp;
      end
      history[1] <= smp_s0;
      for (int c = 2; c < HIST_CYCLES; c++) begin
        history[c] <= history[c-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_start_s0 <= '0;
    end else begin
      for (int k = 0; k < LANES; k++) begin
        sym_start_s0[k] <= trk_dem_stream.lane[k].sym_start && trk_dem_stream.framed && !clear;
      end
    end
  end

  assign flat[0] = smp_s0;
  for (genvar c = 1; c < HIST_CYCLES; c++) begin : g_flat
    assign flat[c] = history[c];
  end

  // positions of the lanes
  assign sym_len = {code_len, 3'b000};

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_pos[k] = last_pos + DEM_POS_W'(k + 1);
      lane_has[k] = counting;
      for (int j = 0; j <= k; j++) begin
        if (sym_start_s0[j]) begin
          lane_pos[k] = next_base + DEM_POS_W'(k - j);
          lane_has[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting  <= 1'b0;
      last_pos  <= '0;
      next_base <= '0;
    end else if (clear) begin
      counting  <= 1'b0;
      last_pos  <= '0;
      next_base <= '0;
    end else begin
      counting <= lane_has[LANES-1];
      last_pos <= lane_pos[LANES-1];
      if (|sym_start_s0) begin
        next_base <= next_base + DEM_POS_W'(sym_len);
      end
    end
  end

  // despreading, first two adder levels
  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      if (lane_has[k]) begin
        for (int g = 0; g < QUADS; g++) begin
          quad_s1[k][g] <= quad_sum(k, g);
        end
        pos_s1[k] <= lane_pos[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_s1 <= '0;
      has_s2 <= '0;
    end else begin
      has_s1 <= clear ? '0 : lane_has;
      has_s2 <= clear ? '0 : has_s1;
    end
  end

  // despreading, last two adder levels
  always_ff @(posedge clk) begin
    for (int k = 0; k < LANES; k++) begin
      if (has_s1[k]) begin
        dsp_s2[k].i <= DSP_W'(quad_s1[k][0].i) + DSP_W'(quad_s1[k][1].i) + DSP_W'(quad_s1[k][2].i)
            + DSP_W'(quad_s1[k][3].i);
        dsp_s2[k].q <= DSP_W'(quad_s1[k][0].q) + DSP_W'(quad_s1[k][1].q) + DSP_W'(quad_s1[k][2].q)
            + DSP_W'(quad_s1[k][3].q);
        pos_s2[k] <= pos_s1[k];
      end
    end
  end

  // half selection
  assign half0_len   = sym_ns >> 1;
  assign half1_len   = sym_ns - half0_len;
  assign window_last = chan_window - 1'b1;

  // lanes after the completing lane join no half, which is safe because the next window is at least
  // 24 samples on
  always_comb begin
    done_any = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      rel[k] = pos_s2[k] - end_cur;
      in_window[k] = has_s2[k] && !rel[k][DEM_POS_W-1]
          && rel[k][DEM_POS_W-1:REL_LOW_W] == '0 && rel[k][REL_LOW_W-1:0] < chan_window;
      at_end[k] = has_s2[k] && !rel[k][DEM_POS_W-1]
          && (rel[k][DEM_POS_W-1:REL_LOW_W] != '0 || rel[k][REL_LOW_W-1:0] >= window_last);
      take[k] = half_open && in_window[k] && !done_any;
      done_any = done_any || (half_open && at_end[k]);
    end
  end

  assign take_any = |take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_open  <= 1'b0;
      half_index <= 1'b0;
      sym_count  <= '0;
      end_cur    <= '0;
    end else if (clear) begin
      half_open  <= 1'b0;
      half_index <= 1'b0;
      sym_count  <= '0;
      end_cur    <= '0;
    end else if (arm) begin
      half_open  <= 1'b1;
      half_index <= 1'b0;
      sym_count  <= '0;
      end_cur    <= arm_end;
    end else if (done_any) begin
      half_index <= !half_index;
      end_cur    <= end_cur + DEM_POS_W'(half_index ? half1_len : half0_len);
      if (half_index) begin
        sym_count <= sym_count + 1'b1;
        if (sym_count == symbols - 1'b1) begin
          half_open <= 1'b0;
        end
      end
    end
  end

  // product pipeline, a lane outside the window contributes a zero tap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s3  <= '0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      take_s3  <= take;
      valid_s4 <= |take_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (take_any) begin
      for (int k = 0; k < LANES; k++) begin
        rel_s3[k] <= rel[k][REL_LOW_W-1:0];
      end
      dsp_s3 <= dsp_s2;
    end
  end

  // contributing window taps
  always_ff @(posedge clk) begin
    if (|take_s3) begin
      for (int k = 0; k < LANES; k++) begin
        tap_s4[k] <= take_s3[k] ? window[rel_s3[k]] : '0;
      end
      dsp_s4 <= dsp_s3;
    end
  end

  // conj(h) * D
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int k = 0; k < LANES; k++) begin
        prod_s5[k].ii <= PROD_W'(tap_s4[k].i) * PROD_W'(dsp_s4[k].i);
        prod_s5[k].qq <= PROD_W'(tap_s4[k].q) * PROD_W'(dsp_s4[k].q);
        prod_s5[k].iq <= PROD_W'(tap_s4[k].i) * PROD_W'(dsp_s4[k].q);
        prod_s5[k].qi <= PROD_W'(tap_s4[k].q) * PROD_W'(dsp_s4[k].i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      for (int k = 0; k < LANES; k++) begin
        lane_s6[k].i <= LANE_SUM_W'(prod_s5[k].ii) + LANE_SUM_W'(prod_s5[k].qq);
        lane_s6[k].q <= LANE_SUM_W'(prod_s5[k].iq) - LANE_SUM_W'(prod_s5[k].qi);
      end
    end
  end

  // the cycle sum returns to zero after its last product, because a half can end in a cycle
  // without one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_s7 <= '0;
    end else if (valid_s6) begin
      cycle_s7.i <= CYCLE_SUM_W'(lane_s6[0].i) + CYCLE_SUM_W'(lane_s6[1].i)
          + CYCLE_SUM_W'(lane_s6[2].i);
      cycle_s7.q <= CYCLE_SUM_W'(lane_s6[0].q) + CYCLE_SUM_W'(lane_s6[1].q)
          + CYCLE_SUM_W'(lane_s6[2].q);
    end else if (valid_s7) begin
      cycle_s7 <= '0;
    end
  end

  // half index of the completing lane, read with the done flag only
  always_ff @(posedge clk) begin
    if (done_any) begin
      half_s3 <= half_index;
    end
    if (done_s3) begin
      half_s4 <= half_s3;
    end
    if (done_s4) begin
      half_s5 <= half_s4;
    end
    if (done_s5) begin
      half_s6 <= half_s5;
    end
    if (done_s6) begin
      half_s7 <= half_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s3 <= 1'b0;
      done_s4 <= 1'b0;
      done_s5 <= 1'b0;
      done_s6 <= 1'b0;
      done_s7 <= 1'b0;
    end else begin
      done_s3 <= done_any && !clear;
      done_s4 <= done_s3 && !clear;
      done_s5 <= done_s4 && !clear;
      done_s6 <= done_s5 && !clear;
      done_s7 <= done_s6 && !clear;
    end
  end

  // half sums
  assign acc_next.i = acc.i + DEM_Z_W'(cycle_s7.i);
  assign acc_next.q = acc.q + DEM_Z_W'(cycle_s7.q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc            <= '0;
      half0_z        <= '0;
      comb_soft_pair <= '0;
    end else if (clear) begin
      acc            <= '0;
      half0_z        <= '0;
      comb_soft_pair <= '0;
    end else if (arm) begin
      acc                  <= '0;
      comb_soft_pair.valid <= 1'b0;
    end else begin
      comb_soft_pair.valid <= 1'b0;
      if (done_s7) begin
        acc <= '0;
        if (half_s7) begin
          comb_soft_pair.valid   <= 1'b1;
          comb_soft_pair.half[0] <= half0_z;
          comb_soft_pair.half[1] <= acc_next;
        end else begin
          half0_z <= acc_next;
        end
      end else if (valid_s7) begin
        acc <= acc_next;
      end
    end
  end

  // one weighted sample, by its distance from the newest sample of the lane
  function automatic logic signed [TERM_W-1:0] term(input logic signed [CORR_IN_W-1:0] value,
                                                    input logic use_term, input logic negate);
    if (!use_term) begin
      return '0;
    end
    return negate ? -TERM_W'(value) : TERM_W'(value);
  endfunction

  function automatic quad_t quad_sum(input int k, input int g);
    quad_t sum;
    sum = '0;
    for (int t = 0; t < 4; t++) begin
      int m;
      int offset;
      m = 4 * g + t;
      offset = LANES - 1 - k + CHIP_NS * m;
      sum.i = sum.i +
          QUAD_W'(term(flat[offset/LANES][LANES-1-offset%LANES].i, weight_use[m], weight_neg[m]));
      sum.q = sum.q +
          QUAD_W'(term(flat[offset/LANES][LANES-1-offset%LANES].q, weight_use[m], weight_neg[m]));
    end
    return sum;
  endfunction

endmodule
