module itc_dem_soft
  import itc_pkg::*;
  import itc_rxin_sin_pkg::*;
  import itc_sincos_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      clear,
    input dem_pair_t comb_soft_pair,

    output dem_soft_t soft_vit_pair
);

  localparam int unsigned MAG_Z_W = DEM_Z_W;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned V_W = 12;
  localparam int unsigned V_MAX = (1 << (V_W - 1)) - 1;
  localparam int unsigned AMP_BITS = 7;
  localparam int unsigned AMP_SHIFT = 4;
  localparam int unsigned ROT_SHIFT = 7;
  localparam int unsigned ROT_PROD_W = V_W + SINCOS_W;
  localparam int unsigned U_W = V_W + 1;
  localparam int unsigned L_W = U_W + 1;
  localparam int unsigned SOFT_SHIFT = 3;
  localparam int unsigned SOFT_MAX = (1 << (SOFT_W - 1)) - 1;
  localparam int unsigned ERR_W = 8;
  localparam int unsigned ERR_MAX = (1 << (ERR_W - 1)) - 1;
  localparam int unsigned THETA_W = 24;
  localparam int unsigned PROP_SHIFT = 11;
  localparam int unsigned RATE_SHIFT = 7;
  localparam int unsigned PHASE_STAGES = 12;
  localparam logic signed [DEM_Z_W-1:0] Z_LIMIT = DEM_Z_W'(V_MAX);
  localparam logic signed [L_W-1:0] SOFT_LIMIT = L_W'(SOFT_MAX);
  localparam logic signed [L_W-1:0] ERR_LIMIT = L_W'(ERR_MAX);

  typedef struct packed {
    logic signed [V_W-1:0] i;
    logic signed [V_W-1:0] q;
  } v_t;

  typedef struct packed {
    logic signed [ROT_PROD_W-1:0] ic;
    logic signed [ROT_PROD_W-1:0] qs;
    logic signed [ROT_PROD_W-1:0] qc;
    logic signed [ROT_PROD_W-1:0] is;
  } rot_t;

  typedef struct packed {
    logic signed [U_W-1:0] i;
    logic signed [U_W-1:0] q;
  } u_t;

  logic [PHASE_STAGES-1:0] stage_valid;
  logic first_pending;

  logic [1:0][MAG_Z_W-1:0] abs_i_s1;
  logic [1:0][MAG_Z_W-1:0] abs_q_s1;
  dem_z_t [1:0] z_s1;
  logic first_s1;

  logic [1:0][MAG_Z_W-1:0] mag_s2;
  dem_z_t [1:0] z_s2;
  logic first_s2;

  logic [MAG_Z_W-1:0] peak_s3;
  dem_z_t [1:0] z_s3;
  logic first_s3;

  logic [MAG_Z_W-1:0] amplitude;
  logic [MAG_Z_W-1:0] amp_prev;
  logic signed [MAG_Z_W:0] amp_step;
  logic [SHIFT_W-1:0] shift_s4;
  dem_z_t [1:0] z_s4;

  v_t v_s5;
  rot_t rot_s6;
  u_t [1:0] u_s7;

  logic signed [L_W-1:0] l133_s9;
  logic signed [L_W-1:0] l171_s9;
  logic signed [L_W-1:0] err_s9;

  logic signed [ERR_W-1:0] err_s10;
  logic signed [THETA_W-1:0] rate;
  logic [THETA_W-1:0] theta;
  sincos_t cos_theta;
  sincos_t sin_theta;

  logic [1:0][U_W-1:0] abs_a_b;
  logic sel;
  u_t chosen;
  logic [SIN_INDEX_W-1:0] theta_index;

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid   <= '0;
      first_pending <= 1'b1;
    end else if (clear) begin
      stage_valid   <= '0;
      first_pending <= 1'b1;
    end else begin
      stage_valid <= {stage_valid[PHASE_STAGES-2:0], comb_soft_pair.valid};
      if (comb_soft_pair.valid) begin
        first_pending <= 1'b0;
      end
    end
  end

  // magnitudes
  always_ff @(posedge clk) begin
    if (comb_soft_pair.valid) begin
      for (int h = 0; h < 2; h++) begin
        abs_i_s1[h] <= absolute(comb_soft_pair.half[h].i);
        abs_q_s1[h] <= absolute(comb_soft_pair.half[h].q);
      end
      z_s1     <= comb_soft_pair.half;
      first_s1 <= first_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      for (int h = 0; h < 2; h++) begin
        mag_s2[h] <= abs_i_s1[h] >= abs_q_s1[h] ? abs_i_s1[h] + (abs_q_s1[h] >> 2)
            : abs_q_s1[h] + (abs_i_s1[h] >> 2);
      end
      z_s2     <= z_s1;
      first_s2 <= first_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      peak_s3  <= mag_s2[0] >= mag_s2[1] ? mag_s2[0] : mag_s2[1];
      z_s3     <= z_s2;
      first_s3 <= first_s2;
    end
  end

  // amplitude estimate and scaling shift
  assign amp_prev = first_s3 ? peak_s3 : amplitude;
  assign amp_step = $signed({1'b0, peak_s3}) - $signed({1'b0, amplitude});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amplitude <= '0;
    end else if (clear) begin
      amplitude <= '0;
    end else if (stage_valid[2]) begin
      amplitude <= first_s3 ? peak_s3 : amplitude + MAG_Z_W'(amp_step >>> AMP_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      shift_s4 <= scale_shift(amp_prev);
      z_s4     <= z_s3;
    end
  end

  // half 0 is scaled and rotated one cycle ahead of half 1 through the same datapath
  always_ff @(posedge clk) begin
    if (stage_valid[3] || stage_valid[4]) begin
      v_s5.i <= scaled(z_s4[stage_valid[4]].i, shift_s4);
      v_s5.q <= scaled(z_s4[stage_valid[4]].q, shift_s4);
    end
  end

  // rotation by -theta
  always_ff @(posedge clk) begin
    if (stage_valid[4] || stage_valid[5]) begin
      rot_s6.ic <= ROT_PROD_W'(v_s5.i) * ROT_PROD_W'(cos_theta);
      rot_s6.qs <= ROT_PROD_W'(v_s5.q) * ROT_PROD_W'(sin_theta);
      rot_s6.qc <= ROT_PROD_W'(v_s5.q) * ROT_PROD_W'(cos_theta);
      rot_s6.is <= ROT_PROD_W'(v_s5.i) * ROT_PROD_W'(sin_theta);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5] || stage_valid[6]) begin
      u_s7[stage_valid[6]].i <= U_W'((rot_s6.ic + rot_s6.qs) >>> ROT_SHIFT);
      u_s7[stage_valid[6]].q <= U_W'((rot_s6.qc - rot_s6.is) >>> ROT_SHIFT);
    end
  end

  // max-log values and phase decision
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      abs_a_b[h] = u_s7[h].i[U_W-1] ? -u_s7[h].i : u_s7[h].i;
    end
    sel    = abs_a_b[0] < abs_a_b[1];
    chosen = u_s7[sel];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      l133_s9 <= L_W'(abs_a_b[0]) - L_W'(abs_a_b[1]);
      l171_s9 <= L_W'(u_s7[0].i) + L_W'(u_s7[1].i);
      err_s9  <= chosen.i[U_W-1] ? -L_W'(chosen.q) : L_W'(chosen.q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_vit_pair <= '0;
    end else if (clear) begin
      soft_vit_pair <= '0;
    end else begin
      soft_vit_pair.valid <= stage_valid[8];
      if (stage_valid[8]) begin
        soft_vit_pair.s133 <= soft_value(l133_s9);
        soft_vit_pair.s171 <= soft_value(l171_s9);
      end
    end
  end

  // phase loop
  always_ff @(posedge clk) begin
    if (stage_valid[8]) begin
      err_s10 <= err_s9 > ERR_LIMIT ? ERR_W'(ERR_LIMIT)
          : err_s9 < -ERR_LIMIT ? ERR_W'(-ERR_LIMIT) : ERR_W'(err_s9);
    end
  end

  assign theta_index = SIN_INDEX_W'((theta + (THETA_W'(1) << (THETA_W - SIN_INDEX_W - 1)))
      >> (THETA_W - SIN_INDEX_W));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate      <= '0;
      theta     <= '0;
      cos_theta <= SINCOS_W'(SIN_QUARTER);
      sin_theta <= '0;
    end else if (clear) begin
      rate      <= '0;
      theta     <= '0;
      cos_theta <= SINCOS_W'(SIN_QUARTER);
      sin_theta <= '0;
    end else begin
      if (stage_valid[9]) begin
        rate <= rate + (THETA_W'(err_s10) <<< RATE_SHIFT);
      end
      if (stage_valid[10]) begin
        theta <= theta + (THETA_W'(err_s10) << PROP_SHIFT) + rate;
      end
      if (stage_valid[11]) begin
        cos_theta <= sincos_cos(theta_index);
        sin_theta <= sincos_sin(theta_index);
      end
    end
  end

  function automatic logic [MAG_Z_W-1:0] absolute(input logic signed [DEM_Z_W-1:0] value);
    return value[DEM_Z_W-1] ? MAG_Z_W'(-value) : MAG_Z_W'(value);
  endfunction

  // bits up to the leading one, less the seven kept
  function automatic logic [SHIFT_W-1:0] scale_shift(input logic [MAG_Z_W-1:0] value);
    logic [SHIFT_W-1:0] length;
    length = '0;
    for (int b = 0; b < MAG_Z_W; b++) begin
      if (value[b]) begin
        length = SHIFT_W'(b + 1);
      end
    end
    return length > SHIFT_W'(AMP_BITS) ? length - SHIFT_W'(AMP_BITS) : '0;
  endfunction

  function automatic logic signed [V_W-1:0] scaled(input logic signed [DEM_Z_W-1:0] value,
                                                   input logic [SHIFT_W-1:0] shift);
    logic signed [DEM_Z_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > Z_LIMIT) begin
      return V_W'(Z_LIMIT);
    end
    if (shifted < -Z_LIMIT) begin
      return V_W'(-Z_LIMIT);
    end
    return V_W'(shifted);
  endfunction

  function automatic logic signed [SOFT_W-1:0] soft_value(input logic signed [L_W-1:0] value);
    logic signed [L_W-1:0] rounded;
    rounded = (value + L_W'(signed'(1 << (SOFT_SHIFT - 1)))) >>> SOFT_SHIFT;
    if (rounded > SOFT_LIMIT) begin
      return SOFT_W'(SOFT_LIMIT);
    end
    if (rounded < -SOFT_LIMIT) begin
      return SOFT_W'(-SOFT_LIMIT);
    end
    return SOFT_W'(rounded);
  endfunction

endmodule
