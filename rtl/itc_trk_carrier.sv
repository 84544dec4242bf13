module itc_trk_carrier
  import itc_pkg::*;
  import itc_trk_pkg::*;
  import itc_trk_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    clear,
    input logic [  CODE_LEN_W-1:0] code_len,
    input logic [       NCO_W-1:0] nco_freq,
    input logic [GAIN_SHIFT_W-1:0] gain_shift,
    input logic [      RATE_W-1:0] rate_ratio,

    input logic  event_valid,
    input logic  event_negate,
    input corr_t event_prompt,
    input corr_t event_previous,

    output logic                     carrier_seeded,
    output logic                     carrier_gear,
    output logic        [ NCO_W-1:0] carrier_freq,
    output logic                     carrier_valid_s16,
    output logic                     carrier_seed_s16,
    output logic signed [RATE_W-1:0] carrier_rate
);

  localparam int unsigned PRODUCT_W = 2 * CORR_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned LENGTH_W = $clog2(SUM_W + 1);
  localparam int unsigned VECTOR_W = 15;
  localparam int unsigned KEEP_BITS = VECTOR_W - 1;
  localparam int unsigned STEP_W = ANGLE_W + RECIP_W + 1;
  localparam int unsigned STEP_DROP = RECIP_SHIFT + ANGLE_W + $clog2(CHIP_NS) - NCO_W;
  localparam int unsigned HALF_W = NCO_W / 2;
  localparam int unsigned PART_W = 2 * HALF_W + 2;
  localparam int unsigned MID_W = NCO_W + 3;
  localparam int unsigned TOTAL_W = PART_W + HALF_W + 1;
  localparam int unsigned CORDIC_STAGES = (CORDIC_STEPS + 1) / 2;
  localparam int unsigned RATE_STAGE = 4 + CORDIC_STAGES + 5;
  localparam int unsigned SEED_SHIFT = $clog2(SEED_PRODUCTS);
  localparam int unsigned SEED_SUM_W = ANGLE_W + SEED_SHIFT;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned LEAD_W = $clog2(COUNT_W);
  localparam int unsigned GEAR_SHIFT = 3;
  localparam int unsigned GEAR_PRODUCTS = 16;

  logic        [    RATE_STAGE:1] valid_s;
  logic        [    RATE_STAGE:1] seed_s;
  logic signed [   PRODUCT_W-1:0] ii_s1;
  logic signed [   PRODUCT_W-1:0] qq_s1;
  logic signed [   PRODUCT_W-1:0] qi_s1;
  logic signed [   PRODUCT_W-1:0] iq_s1;
  logic                           negate_s1;
  logic signed [       SUM_W-1:0] product_i;
  logic signed [       SUM_W-1:0] product_q;
  logic signed [       SUM_W-1:0] product_i_s2;
  logic signed [       SUM_W-1:0] product_q_s2;
  logic        [    LENGTH_W-1:0] length;
  logic        [    LENGTH_W-1:0] length_s3;
  logic signed [       SUM_W-1:0] product_i_s3;
  logic signed [       SUM_W-1:0] product_q_s3;
  logic        [    LENGTH_W-1:0] drop;
  logic signed [    VECTOR_W-1:0] vector_x;
  logic signed [    VECTOR_W-1:0] vector_y;
  logic                           angle_valid;
  logic signed [     ANGLE_W-1:0] angle;
  logic        [  SEED_SHIFT-1:0] seed_count;
  logic signed [  SEED_SUM_W-1:0] seed_sum;
  logic signed [  SEED_SUM_W-1:0] seed_total;
  logic                           commit;
  logic signed [     ANGLE_W-1:0] step_angle;
  logic signed [      STEP_W-1:0] freq_step_s12;
  logic signed [      STEP_W-1:0] freq_step;
  logic        [       NCO_W-1:0] freq;
  logic signed [        HALF_W:0] freq_part;
  logic signed [      PART_W-1:0] part_low;
  logic signed [      PART_W-1:0] part_high;
  logic signed [      PART_W-1:0] part_ll_s14;
  logic signed [      PART_W-1:0] part_lh_s14;
  logic signed [      PART_W-1:0] part_hl_s15;
  logic signed [      PART_W-1:0] part_hh_s15;
  logic signed [       MID_W-1:0] mid_s15;
  logic signed [     TOTAL_W-1:0] total;
  logic        [     COUNT_W-1:0] carrier_count;
  logic        [      LEAD_W-1:0] count_lead;
  logic        [GAIN_SHIFT_W-1:0] count_shift;
  logic        [GAIN_SHIFT_W-1:0] gain_now;
  logic                           update_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
      seed_s  <= '0;
    end else if (clear) begin
      valid_s <= '0;
      seed_s  <= '0;
    end else begin
      valid_s[1] <= event_valid;
      valid_s[2] <= valid_s[1];
      valid_s[3] <= valid_s[2] && length != '0;
      for (int k = 4; k <= RATE_STAGE; k++) begin
        valid_s[k] <= valid_s[k-1];
      end
      valid_s[5+CORDIC_STAGES] <= angle_valid && commit;
      seed_s[1] <= event_valid && !carrier_seeded;
      for (int k = 2; k <= RATE_STAGE; k++) begin
        seed_s[k] <= seed_s[k-1];
      end
    end
  end

  // prompt times the conjugate of the previous prompt
  always_ff @(posedge clk) begin
    if (event_valid) begin
      ii_s1     <= event_prompt.i * event_previous.i;
      qq_s1     <= event_prompt.q * event_previous.q;
      qi_s1     <= event_prompt.q * event_previous.i;
      iq_s1     <= event_prompt.i * event_previous.q;
      negate_s1 <= event_negate;
    end
  end

  assign product_i = negate_s1 ? -(SUM_W'(ii_s1) + SUM_W'(qq_s1)) : SUM_W'(ii_s1) + SUM_W'(qq_s1);
  assign product_q = negate_s1 ? -(SUM_W'(qi_s1) - SUM_W'(iq_s1)) : SUM_W'(qi_s1) - SUM_W'(iq_s1);

  always_ff @(posedge clk) begin
    if (valid_s[1]) begin
      product_i_s2 <= product_i;
      product_q_s2 <= product_q;
    end
  end

  // larger component bit length
  always_comb begin
    logic [SUM_W-1:0] magnitude;
    magnitude = abs_value(product_i_s2) | abs_value(product_q_s2);
    length = '0;
    for (int b = 0; b < SUM_W; b++) begin
      if (magnitude[b]) begin
        length = LENGTH_W'(b + 1);
      end
    end
  end

  function automatic logic [SUM_W-1:0] abs_value(input logic signed [SUM_W-1:0] x);
    return x < 0 ? SUM_W'(-x) : SUM_W'(x);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s[2]) begin
      product_i_s3 <= product_i_s2;
      product_q_s3 <= product_q_s2;
      length_s3    <= length;
    end
  end

  // 14 bits kept for the cordic
  assign drop     = length_s3 > LENGTH_W'(KEEP_BITS) ? length_s3 - LENGTH_W'(KEEP_BITS) : '0;
  assign vector_x = VECTOR_W'(product_i_s3 >>> drop);
  assign vector_y = VECTOR_W'(product_q_s3 >>> drop);

  itc_trk_cordic #(
      .IN_W(VECTOR_W)
  ) u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .vector_valid(valid_s[3]),
      .vector_x    (vector_x),
      .vector_y    (vector_y),
      .angle_valid (angle_valid),
      .angle       (angle)
  );

  // the seed is the mean of the first four angles, later angles step the word at once
  assign seed_total = seed_sum + SEED_SUM_W'(angle);
  assign commit     = carrier_seeded || seed_count == SEED_SHIFT'(SEED_PRODUCTS - 1);
  assign step_angle = carrier_seeded ? angle : ANGLE_W'(seed_total >>> SEED_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_count <= '0;
      seed_sum   <= '0;
    end else if (clear) begin
      seed_count <= '0;
      seed_sum   <= '0;
    end else if (angle_valid && !carrier_seeded) begin
      seed_count <= seed_count + 1'b1;
      seed_sum   <= seed_total;
    end
  end

  // phase step per symbol to frequency step per sample
  always_ff @(posedge clk) begin
    if (angle_valid && commit) begin
      freq_step_s12 <= STEP_W'(step_angle) * $signed({1'b0, code_len_recip(code_len)});
    end
  end

  assign freq_step = freq_step_s12 >>> STEP_DROP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_seeded <= 1'b0;
      freq           <= '0;
    end else if (clear) begin
      carrier_seeded <= 1'b0;
      freq           <= '0;
    end else if (valid_s[5+CORDIC_STAGES]) begin
      carrier_seeded <= 1'b1;
      freq <= carrier_seeded ? freq + NCO_W'(freq_step >>> gain_now) : nco_freq + NCO_W'(freq_step);
    end
  end

  // count of the next product
  assign update_done = valid_s[5+CORDIC_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_count <= '0;
    end else if (clear) begin
      carrier_count <= '0;
    end else if (update_done && !carrier_seeded) begin
      carrier_count <= COUNT_W'(SEED_PRODUCTS + 1);
    end else if (update_done && carrier_count != '1) begin
      carrier_count <= carrier_count + 1'b1;
    end
  end

  always_comb begin
    count_lead = '0;
    for (int b = 0; b < COUNT_W; b++) begin
      if (carrier_count[b]) begin
        count_lead = LEAD_W'(b);
      end
    end
  end

  assign count_shift = count_lead < LEAD_W'(GEAR_SHIFT) ? GAIN_SHIFT_W'(GEAR_SHIFT)
      : GAIN_SHIFT_W'(count_lead);

  // gain for the next product, registered off the update path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_now     <= '0;
      carrier_gear <= 1'b0;
    end else if (clear) begin
      gain_now     <= '0;
      carrier_gear <= 1'b0;
    end else if (valid_s[6+CORDIC_STAGES]) begin
      gain_now     <= count_shift < gain_shift ? count_shift : gain_shift;
      carrier_gear <= carrier_count < COUNT_W'(GEAR_PRODUCTS) && count_shift < gain_shift;
    end
  end

  // rate = floor(F * ratio / 2^32) from 17 x 17 partial products, low half of F first
  always_comb begin
    if (valid_s[6+CORDIC_STAGES]) begin
      freq_part = {1'b0, freq[HALF_W-1:0]};
    end else begin
      freq_part = {freq[NCO_W-1], freq[NCO_W-1-:HALF_W]};
    end
  end

  assign part_low  = PART_W'(freq_part) * $signed({1'b0, rate_ratio[HALF_W-1:0]});
  assign part_high = PART_W'(freq_part) * $signed({1'b0, rate_ratio[NCO_W-1-:HALF_W]});

  always_ff @(posedge clk) begin
    if (valid_s[6+CORDIC_STAGES]) begin
      part_ll_s14 <= part_low;
      part_lh_s14 <= part_high;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[7+CORDIC_STAGES]) begin
      part_hl_s15 <= part_low;
      part_hh_s15 <= part_high;
      mid_s15     <= MID_W'(part_lh_s14) + MID_W'(part_ll_s14 >>> HALF_W);
    end
  end

  assign total = (TOTAL_W'(part_hh_s15) <<< HALF_W) + TOTAL_W'(part_hl_s15) + TOTAL_W'(mid_s15);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_rate <= '0;
    end else if (clear) begin
      carrier_rate <= '0;
    end else if (valid_s[8+CORDIC_STAGES]) begin
      carrier_rate <= RATE_W'(total >>> HALF_W);
    end
  end

  assign carrier_freq      = freq;
  assign carrier_valid_s16 = valid_s[RATE_STAGE];
  assign carrier_seed_s16  = seed_s[RATE_STAGE];

endmodule
