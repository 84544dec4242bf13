module itc_dem_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          clear,
    input logic        [PAY_BYTES_W-1:0] bytes,
    input logic                          pair_valid,
    input logic                          soft_valid,
    input logic                          byte_valid,
    input logic        [PAY_BYTES_W-1:0] byte_index,
    input dem_result_t                   dem_ctl_result,

    input logic                  half_open,
    input logic                  due,
    input logic                  queue_valid,
    input logic                  take_queue,
    input logic                  reading,
    input logic [PAY_STEP_W-1:0] read_step,
    input logic [PAY_STEP_W-1:0] written_steps
);

  localparam int unsigned SYMBOL_CYCLES_MIN = 16;
  localparam int unsigned SURVIVOR_WORDS = 128;
  localparam int unsigned GAP_W = 5;

  logic [GAP_W-1:0] since_pair;
  logic pair_seen;
  logic [PAY_BYTES_W:0] next_index;
  logic result_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pair  <= '0;
      pair_seen   <= 1'b0;
      next_index  <= '0;
      result_seen <= 1'b0;
    end else if (clear) begin
      since_pair  <= '0;
      pair_seen   <= 1'b0;
      next_index  <= '0;
      result_seen <= 1'b0;
    end else begin
      if (pair_valid) begin
        since_pair <= '0;
        pair_seen  <= 1'b1;
      end else if (since_pair != '1) begin
        since_pair <= since_pair + 1'b1;
      end
      if (byte_valid) begin
        next_index <= next_index + 1'b1;
      end
      if (dem_ctl_result.valid) begin
        result_seen <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // symbol rate
  a_symbol_spacing :
  assert property (pair_valid && pair_seen |-> since_pair >= GAP_W'(SYMBOL_CYCLES_MIN - 1));
  a_pair_while_open :
  assert property (pair_valid |-> $past(half_open, 6));
  a_soft_follows_pair :
  assert property (pair_valid ##1 !clear [* 10] |-> soft_valid);

  // traceback
  a_queue_free :
  assert property (due |-> !queue_valid || take_queue);
  a_read_written :
  assert property (reading |-> read_step < written_steps);
  a_read_not_overwritten :
  assert property (reading |-> written_steps - read_step <= PAY_STEP_W'(SURVIVOR_WORDS));

  // outputs
  a_byte_order :
  assert property (byte_valid |-> byte_index == next_index[PAY_BYTES_W-1:0]
                   && next_index < (PAY_BYTES_W + 1)'(bytes));
  a_result_once :
  assert property (dem_ctl_result.valid |-> !result_seen);
  a_result_after_bytes :
  assert property (dem_ctl_result.valid |-> next_index == (PAY_BYTES_W + 1)'(bytes));
  a_result_bytes :
  assert property (dem_ctl_result.valid |-> dem_ctl_result.bytes == bytes);

  c_payload_decoded :
  cover property (dem_ctl_result.valid && dem_ctl_result.crc_ok);
  c_crc_fail :
  cover property (dem_ctl_result.valid && !dem_ctl_result.crc_ok);
  c_half_open :
  cover property (half_open);

endmodule

bind itc_dem itc_dem_chk u_dem_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .bytes         (ctl_rx_cfg.pay.bytes),
    .pair_valid    (comb_soft_pair.valid),
    .soft_valid    (soft_vit_pair.valid),
    .byte_valid    (dem_ctl_byte.valid),
    .byte_index    (dem_ctl_byte.index),
    .dem_ctl_result(dem_ctl_result),
    .half_open     (u_comb.half_open),
    .due           (u_vit.regular_due || u_vit.final_due),
    .queue_valid   (u_vit.queue_valid),
    .take_queue    (u_vit.take_queue),
    .reading       (u_vit.reading),
    .read_step     (u_vit.read_step),
    .written_steps (u_vit.step)
);
