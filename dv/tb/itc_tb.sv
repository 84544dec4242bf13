module itc_tb #(
  parameter int ANTENNAS          = 4,
  parameter int ADC_DEPTH_LOG2    = 19,
  parameter int DE_DEPTH_LOG2     = 14,
  parameter int TX_DEPTH_LOG2     = 18,
  parameter int STROBE_DEPTH_LOG2 = 16,
  parameter int EVENT_DEPTH_LOG2  = 12
) ();

  // written from cocotb
  /* verilator lint_off UNDRIVEN */
  logic        clk;
  logic [63:0] watchdog_limit;
  /* verilator lint_on UNDRIVEN */

  logic [39:0] tb_time;
  logic [39:0] tb_time_next;
  logic        tb_sync;
  logic [63:0] cycle_count;
  logic        watchdog_fired;

  logic        checks_started;

  initial begin
    cycle_count    = '0;
    watchdog_fired = 1'b0;
    checks_started = 1'b0;
    $assertoff;
  end

  // the checkers wait for the falling edge after the first rising edge, which the harness places
  // inside the reset. A synchronized reset that is already low at time 0 never falls, so the
  // flops it resets keep their random start values until that first rising edge.
  always @(negedge clk) begin
    if (!checks_started && cycle_count != '0) begin
      checks_started <= 1'b1;
      $asserton;
    end
  end

  itc_tb_timebase u_timebase (
    .clk         (clk),
    .tb_time     (tb_time),
    .tb_time_next(tb_time_next),
    .tb_sync     (tb_sync)
  );

  for (genvar antenna = 0; antenna < ANTENNAS; antenna++) begin : g_antenna
    itc_tb_antenna #(
      .INDEX            (antenna),
      .ADC_DEPTH_LOG2   (ADC_DEPTH_LOG2),
      .DE_DEPTH_LOG2    (DE_DEPTH_LOG2),
      .TX_DEPTH_LOG2    (TX_DEPTH_LOG2),
      .STROBE_DEPTH_LOG2(STROBE_DEPTH_LOG2),
      .EVENT_DEPTH_LOG2 (EVENT_DEPTH_LOG2)
    ) u_antenna (
      .clk         (clk),
      .tb_time     (tb_time),
      .tb_time_next(tb_time_next),
      .tb_sync     (tb_sync)
    );
  end

  // the watchdog ends the run so that a hung test fails in simulated time
  always @(posedge clk) begin
    cycle_count <= cycle_count + 64'd1;
    if (watchdog_limit != '0 && cycle_count >= watchdog_limit && !watchdog_fired) begin
      watchdog_fired <= 1'b1;
      $display("itc_tb watchdog fired after %0d cycles", cycle_count);
      $finish;
    end
  end

endmodule
