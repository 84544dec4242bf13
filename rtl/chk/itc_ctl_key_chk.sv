// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the trackers reset on it
module itc_ctl_key_chk
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         reg_key_write,
    input logic [$clog2(KEY_WORDS)-1:0] reg_key_index,
    input logic [     STS_BLOCKS_W-1:0] reg_key_blocks,
    input logic                         seq_key_load,
    input logic                         seq_key_rx_range,

    /* verilator lint_off UNUSEDSIGNAL */
    input sts_key_t staging,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [AES_W:0] mark_q
);

  localparam int unsigned MARK_W = AES_W + 1;
  localparam logic [MARK_W-1:0] COUNTER_END = MARK_W'(1) << AES_W;

  logic              key_clear;
  logic [MARK_W-1:0] range_start;
  logic [MARK_W-1:0] range_end;
  logic              range_load;
  logic [MARK_W-1:0] used_end_q;

  assign key_clear   = reg_key_write && 32'(reg_key_index) < KEY_SECRET_WORDS;
  assign range_start = MARK_W'(seq_key_rx_range ? staging.rx_counter : staging.tx_counter);
  assign range_end   = range_start + MARK_W'(reg_key_blocks);
  assign range_load  = seq_key_load && reg_key_blocks != '0;

  // end of every range loaded since the last key write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_end_q <= '0;
    end else if (key_clear) begin
      used_end_q <= '0;
    end else if (range_load && range_end > used_end_q) begin
      used_end_q <= range_end;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // no counter reuse under one key
  a_range_above_used :
  assert property (range_load |-> range_start >= used_end_q);

  a_range_fits :
  assert property (range_load |-> range_end <= COUNTER_END);

  a_no_load_on_clear :
  assert property (!(seq_key_load && key_clear));

  // the mark follows the ranges
  a_mark_moves :
  assert property (range_load |=> mark_q == $past(range_end));

  a_mark_cleared :
  assert property (key_clear |=> mark_q == '0);

  a_mark_held :
  assert property (!range_load && !key_clear |=> $stable(mark_q));

  a_mark_used :
  assert property (mark_q == used_end_q);

endmodule

bind itc_ctl_key itc_ctl_key_chk u_ctl_key_chk (.*);
