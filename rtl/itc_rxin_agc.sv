module itc_rxin_agc
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              cfg_enable,
    input logic [GAIN_W-1:0] cfg_gain_init,
    input logic [       3:0] cfg_window_log2,
    input logic [      15:0] cfg_power_high,
    input logic [      15:0] cfg_power_low,
    input logic              start,
    input logic              abort,
    input logic              lock,

    input logic [LANES-1:0][ADC_W-1:0] adc_i_s0,
    input logic [LANES-1:0][ADC_W-1:0] adc_q_s0,

    output logic [GAIN_W-1:0] agc_gain,
    output logic              agc_gain_update,
    input  logic              agc_gain_settled,

    output logic hold_s0
);

  localparam int unsigned SQUARE_W = 2 * ADC_W - 1;
  localparam int unsigned LANE_ENERGY_W = SQUARE_W + 1;
  localparam int unsigned ENERGY_W = LANE_ENERGY_W + $clog2(LANES);
  localparam int unsigned WINDOW_LOG2_MAX = 15;
  localparam int unsigned WINDOW_W = WINDOW_LOG2_MAX;
  localparam int unsigned POWER_SUM_W = ENERGY_W + WINDOW_LOG2_MAX;
  localparam int unsigned DECIDE_CYCLES = 3;
  localparam int unsigned DECIDE_W = $clog2(DECIDE_CYCLES);
  localparam int unsigned SETTLE_BLIND = 3;
  localparam int unsigned SETTLE_AGE_W = $clog2(SETTLE_BLIND + 1);
  localparam logic [GAIN_W-1:0] GAIN_MAX = '1;

  typedef enum logic [2:0] {
    AGC_IDLE        = 3'd0,
    AGC_SETTLE_LOW  = 3'd1,
    AGC_SETTLE_HIGH = 3'd2,
    AGC_MEASURE     = 3'd3,
    AGC_DECIDE      = 3'd4,
    AGC_STEADY      = 3'd5
  } agc_state_e;

  agc_state_e                                         state;
  agc_state_e                                         state_next;

  logic                                               settled_sync;
  logic        [ SETTLE_AGE_W-1:0]                    settle_age;
  logic                                               settle_seen;

  logic        [     WINDOW_W-1:0]                    window_count;
  logic        [     WINDOW_W-1:0]                    window_mask;
  logic                                               window_last;
  logic        [     DECIDE_W-1:0]                    decide_count;
  logic                                               decide_last;

  logic                                               measure_s0;
  logic                                               measure_s1;
  logic                                               measure_s2;
  logic signed [LANE_ENERGY_W-1:0]                    sample_i       [LANES];
  logic signed [LANE_ENERGY_W-1:0]                    sample_q       [LANES];
  logic        [        LANES-1:0][LANE_ENERGY_W-1:0] lane_energy_s0;
  logic        [        LANES-1:0][LANE_ENERGY_W-1:0] lane_energy_s1;
  logic        [     ENERGY_W-1:0]                    energy_s2;
  logic        [  POWER_SUM_W-1:0]                    power_sum;
  logic        [  POWER_SUM_W-1:0]                    power;
  logic                                               power_clear;

  logic                                               step_down;
  logic                                               step_up;
  logic                                               step;

  logic        [       GAIN_W-1:0]                    gain_code;
  logic        [       GAIN_W-1:0]                    gain_shown;
  logic                                               gain_pulse;

  // settle level
  itc_sync #(
      .WIDTH(1)
  ) u_settled_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (agc_gain_settled),
      .q    (settled_sync)
  );

  // window and decision timing
  assign window_mask = WINDOW_W'((1 << cfg_window_log2) - 1);
  assign window_last = window_count == window_mask;
  assign decide_last = decide_count == DECIDE_W'(DECIDE_CYCLES - 1);

  assign power = power_sum >> cfg_window_log2;
  assign step_down = power > POWER_SUM_W'(cfg_power_high) && gain_code != '0;
  assign step_up = !step_down && power < POWER_SUM_W'(cfg_power_low) && gain_code != GAIN_MAX;
  assign step      = state == AGC_DECIDE && decide_last && !lock && !abort && !start
      && (step_down || step_up);

  always_comb begin
    state_next = state;
    unique case (state)
      AGC_SETTLE_LOW: begin
        if (settle_seen && !settled_sync) begin
          state_next = AGC_SETTLE_HIGH;
        end
      end
      AGC_SETTLE_HIGH: begin
        if (settled_sync) begin
          state_next = cfg_enable && !lock ? AGC_MEASURE : AGC_STEADY;
        end
      end
      AGC_MEASURE: begin
        if (lock) begin
          state_next = AGC_STEADY;
        end else if (window_last) begin
          state_next = AGC_DECIDE;
        end
      end
      AGC_DECIDE: begin
        if (decide_last) begin
          if (lock) begin
            state_next = AGC_STEADY;
          end else if (step) begin
            state_next = AGC_SETTLE_LOW;
          end else begin
            state_next = AGC_MEASURE;
          end
        end
      end
      default: begin
      end
    endcase
    if (start) begin
      state_next = AGC_SETTLE_LOW;
    end
    if (abort) begin
      state_next = AGC_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= AGC_IDLE;
    end else if (state_next != state) begin
      state <= state_next;
    end
  end

  // the front end answers a pulse in the next cycle and the synchronizer shows it two cycles
  // later, so a low seen before then can be left from an earlier pulse and is not taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_age <= '0;
    end else if (start || step) begin
      settle_age <= '0;
    end else if (state == AGC_SETTLE_LOW && !settle_seen) begin
      settle_age <= settle_age + 1'b1;
    end
  end

  assign settle_seen = settle_age == SETTLE_AGE_W'(SETTLE_BLIND);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
    end else if (state == AGC_MEASURE || window_count != '0) begin
      window_count <= state == AGC_MEASURE && !window_last ? window_count + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_count <= '0;
    end else if (state == AGC_DECIDE || decide_count != '0) begin
      decide_count <= state == AGC_DECIDE && !decide_last ? decide_count + 1'b1 : '0;
    end
  end

  // gain code
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_code <= '0;
    end else if (start && !abort) begin
      gain_code <= cfg_gain_init;
    end else if (step) begin
      gain_code <= step_down ? gain_code - 1'b1 : gain_code + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_pulse <= 1'b0;
    end else if (gain_pulse || start || step) begin
      gain_pulse <= (start || step) && !abort;
    end
  end

  // A code loaded in the last cycle of a receive would reach the port after the end, because the
  // abort comes a cycle later. The abort therefore cancels the pulse of its own cycle and the port
  // keeps the code shown before.
  assign agc_gain_update = gain_pulse && !abort;
  assign agc_gain = agc_gain_update ? gain_code : gain_shown;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_shown <= '0;
    end else if (agc_gain_update) begin
      gain_shown <= gain_code;
    end
  end

  // flags of the stage-0 samples
  assign hold_s0    = start || state == AGC_SETTLE_LOW || state == AGC_SETTLE_HIGH;
  assign measure_s0 = state == AGC_MEASURE && !lock;

  // power sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measure_s1 <= 1'b0;
      measure_s2 <= 1'b0;
    end else begin
      measure_s1 <= measure_s0 && !abort;
      measure_s2 <= measure_s1 && !abort;
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      sample_i[k] = LANE_ENERGY_W'($signed(adc_i_s0[k]));
      sample_q[k] = LANE_ENERGY_W'($signed(adc_q_s0[k]));
      lane_energy_s0[k] = $unsigned(sample_i[k] * sample_i[k]) +
          $unsigned(sample_q[k] * sample_q[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (measure_s0) begin
      lane_energy_s1 <= lane_energy_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (measure_s1) begin
      energy_s2 <= ENERGY_W'(lane_energy_s1[0]) + ENERGY_W'(lane_energy_s1[1])
          + ENERGY_W'(lane_energy_s1[2]);
    end
  end

  assign power_clear = (state == AGC_SETTLE_HIGH && state_next == AGC_MEASURE)
      || (state == AGC_DECIDE && decide_last) || start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_sum <= '0;
    end else if (power_clear || measure_s2) begin
      power_sum <= power_clear ? '0 : power_sum + POWER_SUM_W'(energy_s2);
    end
  end

endmodule
