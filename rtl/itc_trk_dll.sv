module itc_trk_dll
  import itc_pkg::*;
  import itc_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    clear,
    input logic [GAIN_SHIFT_W-1:0] prop_shift,
    input logic [GAIN_SHIFT_W-1:0] rate_shift,

    input logic  event_valid,
    input corr_t event_early,
    input corr_t event_prompt,
    input corr_t event_late,

    output logic                     dll_valid_s7,
    output logic signed [RATE_W-1:0] dll_step_s7,
    output logic signed [RATE_W-1:0] dll_rate
);

  localparam int unsigned DIFF_W = CORR_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + CORR_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned NORM_FRAC = 12;
  localparam int unsigned WIDE_W = SUM_W + NORM_FRAC;
  localparam int unsigned LENGTH_W = $clog2(CORR_W + 1);
  localparam int unsigned GAIN_POINT = RATE_W - NORM_FRAC;
  localparam int unsigned SCALED_W = RATE_W + 2;

  typedef logic signed [SCALED_W-1:0] scaled_t;

  logic        [          6:1] valid_s;
  logic signed [   DIFF_W-1:0] diff_i_s1;
  logic signed [   DIFF_W-1:0] diff_q_s1;
  corr_t                       prompt_s1;
  logic        [ LENGTH_W-1:0] length;
  logic        [ LENGTH_W-1:0] length_s1;
  logic        [ LENGTH_W-1:0] length_s4;
  logic signed [   DIFF_W-1:0] factor_diff;
  logic signed [   CORR_W-1:0] factor_prompt;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [PRODUCT_W-1:0] product_i_s3;
  logic signed [    SUM_W-1:0] error_s4;
  logic signed [   WIDE_W-1:0] error_wide;
  logic signed [   WIDE_W-1:0] normalized;
  logic signed [   WIDE_W-1:0] normalized_s5;
  logic signed [  ERROR_W-1:0] error_q_s6;
  scaled_t                     error_scaled;
  logic signed [   RATE_W-1:0] step;
  scaled_t                     rate_step;
  scaled_t                     rate_sum;

  // prompt magnitude bit length
  always_comb begin
    logic [CORR_W-1:0] magnitude;
    magnitude = CORR_W'(abs_value(event_prompt.i)) | CORR_W'(abs_value(event_prompt.q));
    length = '0;
    for (int b = 0; b < CORR_W; b++) begin
      if (magnitude[b]) begin
        length = LENGTH_W'(b + 1);
      end
    end
  end

  function automatic logic [CORR_W:0] abs_value(input logic signed [CORR_W-1:0] x);
    return x < 0 ? -(CORR_W + 1)'(x) : (CORR_W + 1)'(x);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else if (clear) begin
      valid_s <= '0;
    end else if (event_valid || valid_s != '0) begin
      valid_s <= {valid_s[5:1], event_valid && length != '0};
    end
  end

  // late minus early, then against the prompt
  always_ff @(posedge clk) begin
    if (event_valid) begin
      diff_i_s1 <= DIFF_W'(event_late.i) - DIFF_W'(event_early.i);
      diff_q_s1 <= DIFF_W'(event_late.q) - DIFF_W'(event_early.q);
      prompt_s1 <= event_prompt;
      length_s1 <= length;
    end
  end

  // one multiplier, in phase product first
  assign factor_diff   = valid_s[1] ? diff_i_s1 : diff_q_s1;
  assign factor_prompt = valid_s[1] ? prompt_s1.i : prompt_s1.q;

  always_ff @(posedge clk) begin
    if (valid_s[1] || valid_s[2]) begin
      product <= factor_diff * factor_prompt;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[2]) begin
      product_i_s3 <= product;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[3]) begin
      error_s4  <= SUM_W'(product_i_s3) + SUM_W'(product);
      length_s4 <= length_s1;
    end
  end

  // e * 2^12 / 2^(2z), floored
  assign error_wide = WIDE_W'(error_s4) <<< NORM_FRAC;
  assign normalized = error_wide >>> {length_s4, 1'b0};

  always_ff @(posedge clk) begin
    if (valid_s[4]) begin
      normalized_s5 <= normalized;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[5]) begin
      error_q_s6 <= normalized_s5 > WIDE_W'(ERROR_LIMIT) ? ERROR_LIMIT
          : normalized_s5 < -WIDE_W'(ERROR_LIMIT) ? -ERROR_LIMIT : ERROR_W'(normalized_s5);
    end
  end

  // proportional step and rate integrator
  assign error_scaled = scaled_t'(error_q_s6) <<< GAIN_POINT;
  assign step         = prop_shift == '0 ? '0 : RATE_W'(error_scaled >>> prop_shift);
  assign rate_step    = rate_shift == '0 ? scaled_t'(0) : scaled_t'(error_scaled >>> rate_shift);
  // theta falls by the rate, so a late path lowers it
  assign rate_sum     = scaled_t'(dll_rate) - rate_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dll_valid_s7 <= 1'b0;
      dll_rate     <= '0;
    end else if (clear) begin
      dll_valid_s7 <= 1'b0;
      dll_rate     <= '0;
    end else if (valid_s[6] || dll_valid_s7) begin
      dll_valid_s7 <= valid_s[6];
      if (valid_s[6]) begin
        dll_rate <= rate_sum > scaled_t'(RATE_LIMIT) ? RATE_LIMIT
            : rate_sum < -scaled_t'(RATE_LIMIT) ? -RATE_LIMIT : RATE_W'(rate_sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[6]) begin
      dll_step_s7 <= step;
    end
  end

endmodule
