module itc_fpd_word
  import itc_pkg::*;
#(
    parameter  int unsigned SUM_W  = MAG_W + 3,
    localparam int unsigned SLOT_W = $clog2(CIR_TAPS_PER_WORD)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                       valid_m0,
    input cir_word_t                  data_m0,
    input logic      [CIR_ADDR_W-1:0] addr_m0,
    input logic      [CODE_LEN_W-1:0] index_m0,
    input logic      [    SLOT_W-1:0] offset,
    input tap_t                       window_last,
    input tap_t                       near_first,
    input logic      [     MAG_W-1:0] threshold,
    input logic      [     MAG_W-1:0] threshold_near,

    output logic                              valid_m4,
    output logic [CIR_ADDR_W-1:0]             addr_m4,
    output logic [           1:0][ MAG_W-1:0] max_mag_m4,
    output logic [           1:0][SLOT_W-1:0] max_slot_m4,
    output logic [           1:0][ SUM_W-1:0] sum_m4,
    output logic                              above_m4,
    output logic [    SLOT_W-1:0]             above_slot_m4
);

  localparam int unsigned TAPS = CIR_TAPS_PER_WORD;
  localparam int unsigned POS_W = TAP_W + 2;

  logic                              valid_m1;
  logic                              valid_m2;
  logic                              valid_m3;
  logic [CIR_ADDR_W-1:0]             addr_m1;
  logic [CIR_ADDR_W-1:0]             addr_m2;
  logic [CIR_ADDR_W-1:0]             addr_m3;

  logic [      TAPS-1:0][ CIR_W-1:0] abs_i_m1;
  logic [      TAPS-1:0][ CIR_W-1:0] abs_q_m1;
  logic [      TAPS-1:0]             window_m1;
  logic [      TAPS-1:0]             near_m1;
  logic [      TAPS-1:0][ CIR_W-1:0] high_m2;
  logic [      TAPS-1:0][ CIR_W-3:0] low_m2;
  logic [      TAPS-1:0]             window_m2;
  logic [      TAPS-1:0]             near_m2;
  logic [      TAPS-1:0][ MAG_W-1:0] mag_m3;
  logic [      TAPS-1:0]             window_m3;
  logic [      TAPS-1:0]             near_m3;

  logic [      TAPS-1:0][ CIR_W-1:0] abs_i;
  logic [      TAPS-1:0][ CIR_W-1:0] abs_q;
  logic [      TAPS-1:0]             window;
  logic [      TAPS-1:0]             near;
  logic [           3:0][ MAG_W-1:0] pair_mag;
  logic [           3:0][SLOT_W-1:0] pair_slot;
  logic [           1:0][ MAG_W-1:0] quad_mag;
  logic [           1:0][SLOT_W-1:0] quad_slot;
  logic [      TAPS-1:0][ MAG_W-1:0] masked;
  logic [           1:0][ SUM_W-1:0] quad_sum;
  logic [      TAPS-1:0]             above;
  logic                              above_any;
  logic [    SLOT_W-1:0]             above_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
      valid_m3 <= 1'b0;
      valid_m4 <= 1'b0;
    end else begin
      valid_m1 <= valid_m0 && !flush;
      valid_m2 <= valid_m1 && !flush;
      valid_m3 <= valid_m2 && !flush;
      valid_m4 <= valid_m3 && !flush;
    end
  end

  // m1: absolute values, window and near membership
  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      logic signed [POS_W-1:0] position;
      abs_i[k]  = data_m0[k].i[CIR_W-1] ? CIR_W'(-data_m0[k].i) : CIR_W'(data_m0[k].i);
      abs_q[k]  = data_m0[k].q[CIR_W-1] ? CIR_W'(-data_m0[k].q) : CIR_W'(data_m0[k].q);
      position  = POS_W'({index_m0, SLOT_W'(k)}) - POS_W'(offset);
      window[k] = !position[POS_W-1] && position <= $signed({2'b00, window_last});
      near[k]   = position >= $signed({2'b00, near_first});
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m0) begin
      addr_m1   <= addr_m0;
      abs_i_m1  <= abs_i;
      abs_q_m1  <= abs_q;
      window_m1 <= window;
      near_m1   <= near;
    end
  end

  // m2: larger and smaller component
  always_ff @(posedge clk) begin
    if (valid_m1) begin
      addr_m2   <= addr_m1;
      window_m2 <= window_m1;
      near_m2   <= near_m1;
      for (int k = 0; k < TAPS; k++) begin
        if (abs_i_m1[k] >= abs_q_m1[k]) begin
          high_m2[k] <= abs_i_m1[k];
          low_m2[k]  <= abs_q_m1[k][CIR_W-1:2];
        end else begin
          high_m2[k] <= abs_q_m1[k];
          low_m2[k]  <= abs_i_m1[k][CIR_W-1:2];
        end
      end
    end
  end

  // m3: magnitude
  always_ff @(posedge clk) begin
    if (valid_m2) begin
      addr_m3   <= addr_m2;
      window_m3 <= window_m2;
      near_m3   <= near_m2;
      for (int k = 0; k < TAPS; k++) begin
        mag_m3[k] <= MAG_W'(high_m2[k]) + MAG_W'(low_m2[k]);
      end
    end
  end

  // m4: half-word reductions
  always_comb begin
    // a tie keeps the earlier slot
    for (int p = 0; p < 4; p++) begin
      if (mag_m3[2*p+1] > mag_m3[2*p]) begin
        pair_mag[p]  = mag_m3[2*p+1];
        pair_slot[p] = SLOT_W'(2 * p + 1);
      end else begin
        pair_mag[p]  = mag_m3[2*p];
        pair_slot[p] = SLOT_W'(2 * p);
      end
    end
    for (int h = 0; h < 2; h++) begin
      if (pair_mag[2*h+1] > pair_mag[2*h]) begin
        quad_mag[h]  = pair_mag[2*h+1];
        quad_slot[h] = pair_slot[2*h+1];
      end else begin
        quad_mag[h]  = pair_mag[2*h];
        quad_slot[h] = pair_slot[2*h];
      end
    end
    for (int k = 0; k < TAPS; k++) begin
      masked[k] = window_m3[k] ? mag_m3[k] : '0;
      above[k]  = window_m3[k] && mag_m3[k] > (near_m3[k] ? threshold_near : threshold);
    end
    for (int h = 0; h < 2; h++) begin
      quad_sum[h] = (SUM_W'(masked[4*h]) + SUM_W'(masked[4*h+1]))
          + (SUM_W'(masked[4*h+2]) + SUM_W'(masked[4*h+3]));
    end
    above_any  = |above;
    above_slot = '0;
    for (int k = TAPS - 1; k >= 0; k--) begin
      if (above[k]) begin
        above_slot = SLOT_W'(k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_m3) begin
      addr_m4       <= addr_m3;
      max_mag_m4    <= quad_mag;
      max_slot_m4   <= quad_slot;
      sum_m4        <= quad_sum;
      above_m4      <= above_any;
      above_slot_m4 <= above_slot;
    end
  end

endmodule
