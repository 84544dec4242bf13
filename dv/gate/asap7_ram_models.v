// the platform's own models are a black box and a register file that ORs each write into the word,
// so gate-level runs use these, which follow the flop versions of itc_ram_sp and itc_ram_1r1w
module fakeram7_128x64 (
    output reg [63:0] rd_out,
    input      [ 6:0] addr_in,
    input             we_in,
    input      [63:0] wd_in,
    input             clk,
    input             ce_in
);

  reg [63:0] mem[0:127];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeregfile_128x64 (
    output reg [63:0] rdata_out,
    input      [ 6:0] raddr_in,
    input             ren_in,
    input             rclk,
    input      [ 6:0] waddr_in,
    input             wen_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             wclk
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // a read of the address written in the same cycle returns the old word
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

// The Liberty file describes the clock gate by a statetable, which yosys cannot read, and the
// platform's Verilog model is built on a sequential primitive, the kind that Verilator mis-evaluates
// in the platform's cells, so the gate is modelled here. Icarus runs the platform's own model and
// skips this one.
`ifndef __ICARUS__
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable_latched;

  // transparent while CLK is low
  always @(CLK or ENA or SE) begin
    if (!CLK) enable_latched = ENA | SE;
  end

  assign GCLK = CLK & enable_latched;

endmodule
`endif
