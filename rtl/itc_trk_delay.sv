module itc_trk_delay
  import itc_pkg::*;
  import itc_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic restart,
    input logic clear,
    input logic advance,

    input logic              peak_zero,
    input logic              frame_lead,
    input logic [LANE_W-1:0] frame_lead_lane,

    input logic                     loop_load,
    input logic                     loop_load_seed,
    input logic signed [RATE_W-1:0] loop_rate,
    input logic signed [RATE_W-1:0] loop_step,

    output logic signed [       1:0] lead_slip,
    output mu_t         [ LANES-1:0] lane_mu,
    output mu_t                      record_mu,
    output logic signed [RATE_W-1:0] delay_rate,
    output logic                     seed_taken
);

  localparam int unsigned DELAY_W = RATE_W + 2;
  localparam int unsigned MU_DROP = RATE_W - MU_FRAC_W;

  typedef logic signed [DELAY_W-1:0] delay_t;

  localparam delay_t SLIP_LATE = delay_t'(3) <<< (RATE_W - 1);
  localparam delay_t SLIP_EARLY = -(delay_t'(1) <<< (RATE_W - 1));

  delay_t                   delay;
  delay_t                   delay_now;
  delay_t                   delay_next;
  delay_t      [   LANES:0] rate_multiple;
  delay_t      [   LANES:0] rate_multiple_now;
  delay_t      [   LANES:0] pend_multiple;
  delay_t      [   LANES:0] base;
  delay_t      [   LANES:0] stepped;
  delay_t      [ LANES-1:0] theta;
  delay_t                   lead_value;
  delay_t                   record_value;
  delay_t                   slip_value;
  delay_t                   one_sample;
  logic signed [RATE_W-1:0] rate;
  logic signed [RATE_W-1:0] pend_step;
  logic signed [RATE_W-1:0] pend_step_kept;
  logic signed [  RATE_W:0] pend_step_sum;
  logic signed [RATE_W-1:0] pend_rate;
  logic                     pend_rate_valid;
  logic                     pend_seed;
  logic                     take;

  // delay ramp
  assign delay_now = restart ? '0 : delay;

  always_comb begin
    for (int k = 0; k <= LANES; k++) begin
      rate_multiple_now[k] = restart ? '0 : rate_multiple[k];
      base[k]              = delay_now - rate_multiple_now[k];
      stepped[k]           = base[k] + delay_t'(pend_step);
    end
  end

  // slip with half a sample of hysteresis, decided at the lead sample
  assign lead_value = stepped[frame_lead_lane];

  always_comb begin
    lead_slip = 2'sd0;
    if (frame_lead) begin
      if (lead_value < SLIP_EARLY) begin
        lead_slip = 2'sd1;
      end else if (lead_value >= SLIP_LATE) begin
        lead_slip = -2'sd1;
      end
    end
  end

  assign one_sample = delay_t'(1) <<< RATE_W;
  assign slip_value = delay_t'(lead_slip) <<< RATE_W;

  // an early slip takes effect at the lead sample and a late one at the sample after it
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      theta[k] = base[k];
      if (frame_lead && LANE_W'(k) >= frame_lead_lane) begin
        theta[k] = stepped[k];
        if (lead_slip > 0 || LANE_W'(k) > frame_lead_lane) begin
          theta[k] = stepped[k] + slip_value;
        end
      end
      lane_mu[k] = mu_t'(theta[k] >>> MU_DROP);
    end
  end

  // record delay at the update sample without the slip, except an early slip at p = 0
  always_comb begin
    record_value = stepped[frame_lead_lane+1'b1];
    if (peak_zero && lead_slip > 0) begin
      record_value = record_value + one_sample;
    end
  end

  assign record_mu  = mu_t'(record_value >>> MU_DROP);

  assign delay_next = frame_lead ? stepped[LANES] + slip_value : base[LANES];
  assign take       = advance && frame_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay         <= '0;
      rate          <= '0;
      rate_multiple <= '0;
    end else if (clear) begin
      delay         <= '0;
      rate          <= '0;
      rate_multiple <= '0;
    end else if (advance) begin
      delay <= delay_next;
      if (take && pend_rate_valid) begin
        rate          <= pend_rate;
        rate_multiple <= pend_multiple;
      end
    end
  end

  // pending update
  assign pend_step_kept = take ? '0 : pend_step;
  assign pend_step_sum  = (RATE_W + 1)'(pend_step_kept) + (RATE_W + 1)'(loop_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_step       <= '0;
      pend_rate       <= '0;
      pend_rate_valid <= 1'b0;
      pend_seed       <= 1'b0;
    end else if (clear) begin
      pend_step       <= '0;
      pend_rate       <= '0;
      pend_rate_valid <= 1'b0;
      pend_seed       <= 1'b0;
    end else if (loop_load) begin
      pend_step       <= saturate_step(pend_step_sum);
      pend_rate       <= loop_rate;
      pend_rate_valid <= 1'b1;
      pend_seed       <= loop_load_seed || (pend_seed && !take);
    end else if (take) begin
      pend_step       <= '0;
      pend_rate_valid <= 1'b0;
      pend_seed       <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_load) begin
      for (int k = 0; k <= LANES; k++) begin
        pend_multiple[k] <= delay_t'(loop_rate) * delay_t'(k);
      end
    end
  end

  function automatic logic signed [RATE_W-1:0] saturate_step(input logic signed [RATE_W:0] x);
    if (x > (RATE_W + 1)'(STEP_LIMIT)) begin
      return STEP_LIMIT;
    end
    if (x < -(RATE_W + 1)'(STEP_LIMIT)) begin
      return -STEP_LIMIT;
    end
    return x[RATE_W-1:0];
  endfunction

  assign delay_rate = restart ? '0 : rate;
  assign seed_taken = take && pend_rate_valid && pend_seed;

endmodule
