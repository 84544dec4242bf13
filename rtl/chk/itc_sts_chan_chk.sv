// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the trackers reset on it
module itc_sts_chan_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic                    abort,
    input logic [STS_BLOCKS_W-1:0] blocks,
    input logic [       AES_W-1:0] counter_init,

    input logic             core_grant,
    input logic             core_done,
    input logic             core_request,
    input logic [AES_W-1:0] core_counter,

    input logic take,
    /* verilator lint_off UNUSEDSIGNAL */
    input sts_code_t code,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic in_flight
);

  logic                    running_q;
  logic [STS_BLOCKS_W-1:0] issued_q;
  logic [STS_BLOCKS_W-1:0] taken_q;
  logic [       AES_W-1:0] first_counter_q;

  // operation, blocks issued and taken, and the starting counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      issued_q  <= '0;
      taken_q   <= '0;
    end else if (abort) begin
      running_q <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
      issued_q  <= '0;
      taken_q   <= '0;
    end else begin
      if (core_grant) issued_q <= issued_q + STS_BLOCKS_W'(1);
      if (take) taken_q <= taken_q + STS_BLOCKS_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      first_counter_q <= counter_init;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // counters C0 + b in order, each once, and K of them
  a_grant_requested :
  assert property (core_grant |-> core_request && running_q && !start && !abort);

  a_grant_counter :
  assert property (core_grant |-> core_counter == first_counter_q + AES_W'(issued_q)
                   && issued_q < blocks);

  // codes in block order, each taken once
  a_take_valid :
  assert property (take |-> code.valid);

  a_code_order :
  assert property (code.valid && !start |-> running_q && code.block == taken_q && taken_q < blocks);

  // every issued block is taken, waiting as the code or in the core
  a_nothing_lost :
  assert property (running_q && !start && !abort |-> 32'(issued_q) == 32'(taken_q)
                   + 32'(code.valid) + 32'(in_flight));

  a_done_in_flight :
  assert property (core_done && running_q && !start && !abort |-> in_flight);

  a_idle :
  assert property (!running_q |-> !code.valid && !core_request);

endmodule

bind itc_sts_chan itc_sts_chan_chk u_sts_chan_chk (.*);
