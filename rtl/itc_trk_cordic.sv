module itc_trk_cordic
  import itc_trk_table_pkg::*;
#(
    parameter int unsigned IN_W = 15,
    parameter int unsigned STEPS_PER_STAGE = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                   vector_valid,
    input logic signed [IN_W-1:0] vector_x,
    input logic signed [IN_W-1:0] vector_y,

    output logic                      angle_valid,
    output logic signed [ANGLE_W-1:0] angle
);

  localparam int unsigned STAGES = (CORDIC_STEPS + STEPS_PER_STAGE - 1) / STEPS_PER_STAGE;
  localparam int unsigned XY_W = IN_W + 2;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  typedef logic signed [XY_W-1:0] xy_t;

  logic [  STAGES:0]              stage_valid;
  xy_t  [STAGES-1:0]              stage_x;
  xy_t  [STAGES-1:0]              stage_y;
  logic [  STAGES:0][ANGLE_W-1:0] stage_angle;
  /* verilator lint_off UNUSEDSIGNAL */
  // the last stage keeps its angle only
  xy_t  [STAGES-1:0]              next_x;
  xy_t  [STAGES-1:0]              next_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGES-1:0][ANGLE_W-1:0] next_angle;

  // left half plane turned by half a turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else if (vector_valid || stage_valid[0]) begin
      stage_valid[0] <= vector_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (vector_valid) begin
      stage_x[0]     <= vector_x < 0 ? -XY_W'(vector_x) : XY_W'(vector_x);
      stage_y[0]     <= vector_x < 0 ? -XY_W'(vector_y) : XY_W'(vector_y);
      stage_angle[0] <= vector_x < 0 ? HALF_TURN : '0;
    end
  end

  // micro-rotations towards the positive x axis
  for (genvar g = 0; g < STAGES; g++) begin : g_stage
    always_comb begin
      xy_t x;
      xy_t y;
      logic [ANGLE_W-1:0] a;
      x = stage_x[g];
      y = stage_y[g];
      a = stage_angle[g];
      for (int k = 0; k < STEPS_PER_STAGE; k++) begin
        int unsigned i;
        xy_t x_shift;
        xy_t y_shift;
        i = g * STEPS_PER_STAGE + k;
        if (i < CORDIC_STEPS) begin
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
      end
      next_x[g]     = x;
      next_y[g]     = y;
      next_angle[g] = a;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[g+1] <= 1'b0;
      end else if (stage_valid[g] || stage_valid[g+1]) begin
        stage_valid[g+1] <= stage_valid[g];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[g]) begin
        stage_angle[g+1] <= next_angle[g];
      end
    end

    if (g < STAGES - 1) begin : g_vector
      always_ff @(posedge clk) begin
        if (stage_valid[g]) begin
          stage_x[g+1] <= next_x[g];
          stage_y[g+1] <= next_y[g];
        end
      end
    end
  end

  assign angle_valid = stage_valid[STAGES];
  assign angle       = stage_angle[STAGES];

endmodule
