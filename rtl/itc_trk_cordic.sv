module itc_trk_cordic
  import itc_trk_table_pkg::*;
#(
    parameter int unsigned IN_W = 15,
    parameter int unsigned STEPS_PER_ROUND = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                   clear,
    input logic                   vector_valid,
    input logic signed [IN_W-1:0] vector_x,
    input logic signed [IN_W-1:0] vector_y,

    output logic                      angle_valid,
    output logic signed [ANGLE_W-1:0] angle
);

  // STEPS_PER_ROUND must divide CORDIC_STEPS
  localparam int unsigned ROUNDS = CORDIC_STEPS / STEPS_PER_ROUND;
  localparam int unsigned ROUND_W = $clog2(ROUNDS);
  localparam int unsigned XY_W = IN_W + 2;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  typedef logic signed [XY_W-1:0] xy_t;

  logic               busy;
  logic [ROUND_W-1:0] round;
  logic               last_round;
  xy_t                vector_x_r;
  xy_t                vector_y_r;
  logic [ANGLE_W-1:0] angle_r;
  xy_t                next_x;
  xy_t                next_y;
  logic [ANGLE_W-1:0] next_angle;

  assign last_round = round == ROUND_W'(ROUNDS - 1);

  // one round per cycle until the last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      round       <= '0;
      angle_valid <= 1'b0;
    end else if (clear) begin
      busy        <= 1'b0;
      round       <= '0;
      angle_valid <= 1'b0;
    end else if (vector_valid || busy || angle_valid) begin
      busy        <= vector_valid || busy && !last_round;
      round       <= vector_valid || !busy ? '0 : round + 1'b1;
      angle_valid <= busy && last_round;
    end
  end

  // left half plane turned by half a turn
  always_ff @(posedge clk) begin
    if (vector_valid) begin
      vector_x_r <= vector_x < 0 ? -XY_W'(vector_x) : XY_W'(vector_x);
      vector_y_r <= vector_x < 0 ? -XY_W'(vector_y) : XY_W'(vector_y);
      angle_r    <= vector_x < 0 ? HALF_TURN : '0;
    end else if (busy) begin
      vector_x_r <= next_x;
      vector_y_r <= next_y;
      angle_r    <= next_angle;
    end
  end

  // micro-rotations towards the positive x axis
  always_comb begin
    xy_t x;
    xy_t y;
    logic [ANGLE_W-1:0] a;
    x = vector_x_r;
    y = vector_y_r;
    a = angle_r;
    for (int k = 0; k < STEPS_PER_ROUND; k++) begin
      int unsigned i;
      xy_t x_shift;
      xy_t y_shift;
      i = int'(round) * STEPS_PER_ROUND + k;
      x_shift = x >>> i;
      y_shift = y >>> i;
      if (y >= 0) begin
        x = x + y_shift;
        y = y - x_shift;
        a = a + ANGLE_W'(atan_step(i));
      end else begin
        x = x - y_shift;
        y = y + x_shift;
        a = a - ANGLE_W'(atan_step(i));
      end
    end
    next_x     = x;
    next_y     = y;
    next_angle = a;
  end

  assign angle = angle_r;

endmodule
