// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the trackers reset on it
module itc_dem_vit_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   clear,
    input logic [PAY_BYTES_W-1:0] bytes,

    input logic       vit_byte_valid,
    input logic [7:0] vit_byte_index,
    input logic       vit_byte_last,

    input logic regular_due,
    input logic final_due,
    input logic queue_valid,
    input logic take_queue,

    /* verilator lint_off UNUSEDSIGNAL */
    // valid flag only
    input dem_soft_t soft_vit_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      acs_busy,
    input logic      acs_last
);

  localparam int unsigned CRC_BYTES = 4;

  logic [7:0] expected_q;
  logic [7:0] last_byte;

  assign last_byte = 8'(bytes) + 8'(CRC_BYTES - 1);

  // bytes issued since the clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else if (clear) begin
      expected_q <= '0;
    end else if (vit_byte_valid) begin
      expected_q <= expected_q + 8'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // data and CRC bytes from 0 in order, each once
  a_byte_order :
  assert property (vit_byte_valid |-> vit_byte_index == expected_q && expected_q <= last_byte);

  a_byte_last :
  assert property (vit_byte_last == (vit_byte_valid && vit_byte_index == last_byte));

  // a traceback request never finds the queue taken
  a_queue_free :
  assert property (regular_due || final_due |-> !queue_valid || take_queue);

  // a soft pair waits for the last round of the step before
  a_pair_spacing :
  assert property (soft_vit_pair.valid |-> !acs_busy || acs_last);

endmodule

bind itc_dem_vit itc_dem_vit_chk u_dem_vit_chk (.*);
