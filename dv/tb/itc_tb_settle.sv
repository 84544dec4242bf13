module itc_tb_settle (
  input  logic clk,
  input  logic agc_gain_update,
  output logic agc_gain_settled
);

  // written from cocotb
  /* verilator lint_off UNDRIVEN */
  logic [15:0] settle_cycles;
  /* verilator lint_on UNDRIVEN */

  logic [15:0] remaining;
  logic [31:0] update_count;

  initial begin
    agc_gain_settled = 1'b1;
    remaining        = '0;
    update_count     = '0;
  end

  // settled drops for max(settle_cycles, 1) cycles after each update pulse
  always @(posedge clk) begin
    if (agc_gain_update) begin
      agc_gain_settled <= 1'b0;
      remaining        <= settle_cycles;
      update_count     <= update_count + 32'd1;
    end else if (!agc_gain_settled) begin
      if (remaining <= 16'd1) begin
        agc_gain_settled <= 1'b1;
      end
      remaining <= remaining - 16'd1;
    end
  end

endmodule
