module itc_rxin_nco
  import itc_pkg::*;
  import itc_rxin_sin_pkg::*;
  import itc_sincos_pkg::*;
#(
    parameter int unsigned TRIG_W = SINCOS_W
) (
    input logic clk,
    input logic rst_n,

    input logic     [NCO_W-1:0] cfg_freq,
    input trk_nco_t             trk_rxin_nco,

    input logic                        start,
    input logic [NCO_W+UNIT_SHIFT-1:0] tag_low_s0,
    input logic                        run_s0,
    input logic                        run_s1,
    input logic                        run_s2,
    input logic                        run_s3,

    output logic        [     NCO_W-1:0]             phase_s4,
    output logic        [NCO_TURN_W-1:0]             turns_s4,
    output logic        [     NCO_W-1:0]             freq_s4,
    output logic signed [     LANES-1:0][TRIG_W-1:0] cos_s4,
    output logic signed [     LANES-1:0][TRIG_W-1:0] sin_s4
);

  localparam int unsigned PART_W = 16;
  localparam int unsigned PRODUCT_W = NCO_W + UNIT_SHIFT;
  localparam int unsigned TOP_W = PRODUCT_W - 2 * PART_W;
  localparam int unsigned MID_W = PRODUCT_W - PART_W;
  localparam logic [NCO_W-1:0] INDEX_ROUND = NCO_W'(1) << (NCO_W - SIN_INDEX_W - 1);

  logic        [            NCO_W-1:0]                  freq_s0;
  logic        [            NCO_W-1:0]                  freq_s1;
  logic        [            NCO_W-1:0]                  freq_s2;
  logic        [            NCO_W-1:0]                  freq_s3;
  logic        [            NCO_W-1:0]                  step3_s2;
  logic signed [            NCO_W+1:0]                  step3_wide_s2;
  logic        [       NCO_TURN_W-1:0]                  turns_s2;
  logic        [       NCO_TURN_W-1:0]                  turns_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  // the low word repeats the wrapped phase
  logic        [ NCO_TURN_W+NCO_W-1:0]                  unwrapped_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            LANES-1:0][      NCO_W-1:0] lane_offset_s2;
  logic        [            NCO_W-1:0]                  phase_s2;
  logic        [            NCO_W-1:0]                  phase_s3;
  logic        [            LANES-1:0][SIN_INDEX_W-1:0] index_s3;

  logic        [        PRODUCT_W-1:0]                  time_part;
  logic        [        PRODUCT_W-1:0]                  freq_part;
  logic        [2*PART_W-1:UNIT_SHIFT]                  start_low_s1;
  logic        [            MID_W-1:0]                  start_cross_a_s1;
  logic        [            MID_W-1:0]                  start_cross_b_s1;
  logic        [            TOP_W-1:0]                  start_top_s1;
  logic        [            TOP_W-1:0]                  start_top;
  /* verilator lint_off UNUSEDSIGNAL */
  // the six bits below the sample step do not reach the phase
  logic        [         2*PART_W-1:0]                  start_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            MID_W-1:0]                  start_mid;
  logic                                                 first_s1;
  logic        [            NCO_W-1:0]                  start_phase;

  logic        [            LANES-1:0][      NCO_W-1:0] lane_phase;

  // frequency of the stage-0 samples
  assign freq_s0 = trk_rxin_nco.valid ? trk_rxin_nco.freq : cfg_freq;

  always_ff @(posedge clk) begin
    if (run_s0) begin
      freq_s1 <= freq_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (run_s1) begin
      freq_s2           <= freq_s1;
      step3_s2          <= freq_s1 + (freq_s1 << 1);
      step3_wide_s2     <= (NCO_W + 2)'($signed(freq_s1)) * 3;
      lane_offset_s2[0] <= INDEX_ROUND;
      lane_offset_s2[1] <= freq_s1 + INDEX_ROUND;
      lane_offset_s2[2] <= (freq_s1 << 1) + INDEX_ROUND;
    end
  end

  // start phase floor(f * T / 64) from the low 38 bits of the product, the
  // frequency read as signed and extended so that the product is exact mod 2^38
  assign time_part = tag_low_s0;
  assign freq_part = PRODUCT_W'($signed(freq_s0));

  always_comb begin
    start_top = '0;
    start_top += TOP_W'(time_part[TOP_W-1:0] * freq_part[2*PART_W+:TOP_W]);
    start_top += TOP_W'(time_part[PART_W+:TOP_W] * freq_part[PART_W+:TOP_W]);
    start_top += TOP_W'(time_part[2*PART_W+:TOP_W] * freq_part[TOP_W-1:0]);
  end

  assign start_low = time_part[PART_W-1:0] * freq_part[PART_W-1:0];

  always_ff @(posedge clk) begin
    if (start) begin
      start_low_s1     <= start_low[2*PART_W-1:UNIT_SHIFT];
      start_cross_a_s1 <= MID_W'(time_part[PART_W-1:0] * freq_part[PART_W+:PART_W]);
      start_cross_b_s1 <= MID_W'(time_part[PART_W+:PART_W] * freq_part[PART_W-1:0]);
      start_top_s1     <= start_top;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_s1 <= 1'b0;
    end else if (first_s1 || start) begin
      first_s1 <= start;
    end
  end

  assign start_mid = start_cross_a_s1 + start_cross_b_s1 + MID_W'(start_low_s1[2*PART_W-1:PART_W])
      + {start_top_s1, PART_W'(0)};
  assign start_phase = {start_mid, start_low_s1[PART_W-1:UNIT_SHIFT]};

  // phase of lane 0, loaded for the start samples as they enter stage 2
  always_ff @(posedge clk) begin
    if (first_s1) begin
      phase_s2 <= start_phase;
    end else if (run_s2) begin
      phase_s2 <= phase_s2 + step3_s2;
    end
  end

  // whole turns of the unwrapped phase, every word taken as signed
  assign unwrapped_next = {turns_s2, phase_s2} + (NCO_TURN_W + NCO_W)'(step3_wide_s2);

  always_ff @(posedge clk) begin
    if (first_s1) begin
      turns_s2 <= '0;
    end else if (run_s2) begin
      turns_s2 <= unwrapped_next[NCO_TURN_W+NCO_W-1:NCO_W];
    end
  end

  // rounded table index per lane
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_phase[k] = phase_s2 + lane_offset_s2[k];
    end
  end

  always_ff @(posedge clk) begin
    if (run_s2) begin
      phase_s3 <= phase_s2;
      turns_s3 <= turns_s2;
      freq_s3  <= freq_s2;
      for (int k = 0; k < LANES; k++) begin
        index_s3[k] <= lane_phase[k][NCO_W-1-:SIN_INDEX_W];
      end
    end
  end

  // quarter-wave lookup
  always_ff @(posedge clk) begin
    if (run_s3) begin
      phase_s4 <= phase_s3;
      turns_s4 <= turns_s3;
      freq_s4  <= freq_s3;
      for (int k = 0; k < LANES; k++) begin
        cos_s4[k] <= TRIG_W'(sincos_cos(index_s3[k]));
        sin_s4[k] <= TRIG_W'(sincos_sin(index_s3[k]));
      end
    end
  end

endmodule
