module itc_clk_gate (
    input  logic clk,
    input  logic enable,
    output logic gclk
);

`ifdef ITC_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gclk)
  );
`else
  // the enable is taken on the falling edge, so it is stable while clk is high and the model needs
  // no latch
  logic enable_low;

  always_ff @(negedge clk) begin
    enable_low <= enable;
  end

  assign gclk = clk & enable_low;
`endif

endmodule
