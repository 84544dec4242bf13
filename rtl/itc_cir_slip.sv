module itc_cir_slip
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear,

    input  tap_t       taps,
    input  tap_t       peak_tap,
    output tap_t [1:0] slip_tap,

    // stage s0
    input  acq_lane_t [LANES-1:0]      lane_s0,
    input  corr_t     [LANES-1:0]      y_s0,
    output logic      [LANES-1:0][1:0] hit_s0,
    output logic      [LANES-1:0]      straddle_s0,
    output logic                       candidate_s0,
    input  logic      [LANES-1:0]      capture_s0,
    input  logic      [LANES-1:0]      mean_s0,
    input  logic      [LANES-1:0]      drop_s0,

    // stage s1
    input  corr_t [LANES-1:0]           y_s1,
    output logic                        straddle_s1,
    output logic                        resolved_s1,
    output logic  [LANES-1:0]           step_valid_s1,
    output logic  [LANES-1:0][CORR_W:0] step_i_s1,
    output logic  [LANES-1:0][CORR_W:0] step_q_s1,
    output logic  [LANES-1:0]           mean_s1,
    output logic  [LANES-1:0]           drop_s1
);

  localparam int unsigned SLIPS = 2;
  localparam int unsigned SLIP_S = 0;
  localparam int unsigned SLIP_O = 1;

  logic                        pending;
  logic  [      1:0]           have;
  corr_t [      1:0]           last_hit;
  logic  [LANES-1:0]           index_s0;
  logic  [LANES-1:0][CORR_W:0] sum_i;
  logic  [LANES-1:0][CORR_W:0] sum_q;
  corr_t [LANES-1:0]           mean_next;
  logic  [LANES-1:0]           capture_s1;
  logic  [LANES-1:0]           index_s1;
  corr_t [LANES-1:0]           mean_value_s1;
  logic  [LANES-1:0]           keep_s1;

  // taps p - 2 and p - 1
  always_comb begin
    slip_tap[SLIP_O] = (peak_tap == '0) ? taps - 1'b1 : peak_tap - 1'b1;
    if (peak_tap == '0) begin
      slip_tap[SLIP_S] = taps - TAP_W'(2);
    end else if (peak_tap == TAP_W'(1)) begin
      slip_tap[SLIP_S] = taps - 1'b1;
    end else begin
      slip_tap[SLIP_S] = peak_tap - TAP_W'(2);
    end
  end

  // hits
  // a straddled lane of tap p - 2 is followed by tap p, so lane 2 waits for the next cycle
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int t = 0; t < SLIPS; t++) begin
        hit_s0[l][t] = lane_s0[l].use_lag && lane_s0[l].tap == slip_tap[t];
      end
    end
    for (int l = 0; l < LANES - 1; l++) begin
      straddle_s0[l] = lane_s0[l].tap == slip_tap[SLIP_S] && lane_s0[l+1].tap == peak_tap;
      hit_s0[l][SLIP_S] = hit_s0[l][SLIP_S] && !straddle_s0[l];
    end
    straddle_s0[LANES-1] = 1'b0;
    candidate_s0 = hit_s0[LANES-1][SLIP_S];
    hit_s0[LANES-1][SLIP_S] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      pending <= candidate_s0 && (capture_s0[LANES-1] || drop_s0[LANES-1]) && !flush;
    end
  end

  assign straddle_s1 = pending && lane_s0[0].tap == peak_tap;
  assign resolved_s1 = pending && !straddle_s1;

  // mean of the last hit and this lane, or the lane alone before the first hit
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      index_s0[l] = lane_s0[l].tap == slip_tap[SLIP_O];
      sum_i[l] = {last_hit[index_s0[l]].i[CORR_W-1], last_hit[index_s0[l]].i}
          + {y_s0[l].i[CORR_W-1], y_s0[l].i};
      sum_q[l] = {last_hit[index_s0[l]].q[CORR_W-1], last_hit[index_s0[l]].q}
          + {y_s0[l].q[CORR_W-1], y_s0[l].q};
      mean_next[l].i = have[index_s0[l]] ? sum_i[l][CORR_W:1] : y_s0[l].i;
      mean_next[l].q = have[index_s0[l]] ? sum_q[l][CORR_W:1] : y_s0[l].q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_s1 <= '0;
      mean_s1    <= '0;
      drop_s1    <= '0;
    end else begin
      capture_s1 <= flush ? '0 : capture_s0;
      mean_s1    <= flush ? '0 : mean_s0;
      drop_s1    <= flush ? '0 : drop_s0;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (capture_s0[l] || mean_s0[l]) begin
        index_s1[l]      <= index_s0[l];
        mean_value_s1[l] <= mean_next[l];
      end
    end
  end

  // lane value y + D·m in RUN and D·m in OWE, a stage ahead of the accumulate
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      step_valid_s1[l] = mean_s1[l] || drop_s1[l];
      step_i_s1[l] = (drop_s1[l] ? '0 : (CORR_W + 1)'(y_s1[l].i))
          + (mean_s1[l] ? (CORR_W + 1)'(mean_value_s1[l].i) : '0);
      step_q_s1[l] = (drop_s1[l] ? '0 : (CORR_W + 1)'(y_s1[l].q))
          + (mean_s1[l] ? (CORR_W + 1)'(mean_value_s1[l].q) : '0);
    end
  end

  // last hit of each slip tap
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      keep_s1[l] = capture_s1[l] && !(l == LANES - 1 && straddle_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have <= '0;
    end else if (clear) begin
      have <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (keep_s1[l]) have[index_s1[l]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (keep_s1[l]) last_hit[index_s1[l]] <= y_s1[l];
    end
  end

endmodule
