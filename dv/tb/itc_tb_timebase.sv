module itc_tb_timebase #(
  parameter int TIME_WIDTH = 40
) (
  input  logic                  clk,
  output logic [TIME_WIDTH-1:0] tb_time,
  output logic [TIME_WIDTH-1:0] tb_time_next,
  output logic                  tb_sync
);

  localparam logic [TIME_WIDTH-1:0] CYCLE_STEP = TIME_WIDTH'(192);

  // written from cocotb
  /* verilator lint_off UNDRIVEN */
  logic                  run;
  logic [TIME_WIDTH-1:0] start_time;
  logic                  jump_request;
  logic                  jump_sync;
  logic                  jump_at_enable;
  logic [TIME_WIDTH-1:0] jump_at;
  logic [TIME_WIDTH-1:0] jump_value;
  /* verilator lint_on UNDRIVEN */

  logic                  jump_acknowledge;
  logic                  jump_fire;
  logic [TIME_WIDTH-1:0] natural_next;
  logic [63:0]           jump_count;

  initial begin
    jump_acknowledge = 1'b0;
    jump_count       = '0;
    tb_sync          = 1'b0;
  end

  // a jump shows jump_value in the cycle that would have shown jump_at
  assign natural_next = tb_time + CYCLE_STEP;
  assign jump_fire    = run && (jump_request != jump_acknowledge)
                        && (!jump_at_enable || natural_next == jump_at);

  always_comb begin
    if (!run) begin
      tb_time_next = start_time;
    end else if (jump_fire) begin
      tb_time_next = jump_value;
    end else begin
      tb_time_next = natural_next;
    end
  end

  always @(posedge clk) begin
    tb_time <= tb_time_next;
    tb_sync <= jump_fire && jump_sync;
    if (jump_fire) begin
      jump_acknowledge <= jump_request;
      jump_count       <= jump_count + 64'd1;
    end
  end

endmodule
