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
    input logic [PAY_STEP_W-1:0] written_steps,

    input logic take_any,
    input logic arm,
    input logic done_s7,
    input logic half_s7,
    input logic survivor_write,
    input logic vit_byte_valid
);

  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned TAKE_STAGES = 5;
  localparam int unsigned SOFT_STAGES = 10;

  localparam int unsigned SYMBOL_CYCLES_MIN = 16;
  localparam int unsigned SURVIVOR_WORDS = 128;
  localparam int unsigned SURVIVOR_ADDR_W = $clog2(SURVIVOR_WORDS);
  localparam int unsigned GAP_W = 5;

  logic [GAP_W-1:0] since_pair;
  logic pair_seen;
  logic [PAY_BYTES_W:0] next_index;
  logic result_seen;

  // operation tags, a new epoch at every start and abort
  logic [EPOCH_W-1:0] epoch;
  logic [EPOCH_W-1:0] take_tag[TAKE_STAGES];
  logic [TAKE_STAGES-1:0] take_pipe;
  logic take_stale;
  logic acc_stale;
  logic half0_stale;
  logic [EPOCH_W-1:0] pair_tag;
  logic [EPOCH_W-1:0] soft_tag[SOFT_STAGES];
  logic [EPOCH_W-1:0] step_tag;
  logic [EPOCH_W-1:0] survivor_tag[SURVIVOR_WORDS];
  logic [EPOCH_W-1:0] queue_tag;
  logic [EPOCH_W-1:0] trace_tag;
  logic [EPOCH_W-1:0] byte_tag;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (clear) begin
      epoch <= epoch + 1'b1;
    end
  end

  // window products on their way into the half sums, and the sums they reach
  always_ff @(posedge clk) begin
    take_tag[0]  <= epoch;
    take_pipe[0] <= take_any;
    for (int s = 1; s < TAKE_STAGES; s++) begin
      take_tag[s]  <= take_tag[s-1];
      take_pipe[s] <= take_pipe[s-1];
    end
  end

  assign take_stale = take_pipe[TAKE_STAGES-1] && take_tag[TAKE_STAGES-1] != epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_stale   <= 1'b0;
      half0_stale <= 1'b0;
    end else if (clear || arm) begin
      acc_stale   <= 1'b0;
      half0_stale <= clear ? 1'b0 : half0_stale;
    end else if (done_s7) begin
      acc_stale <= 1'b0;
      if (!half_s7) begin
        half0_stale <= acc_stale || take_stale;
      end
    end else begin
      acc_stale <= acc_stale || take_stale;
    end
  end

  // soft values, survivor words, tracebacks and bytes
  always_ff @(posedge clk) begin
    pair_tag    <= epoch;
    soft_tag[0] <= pair_tag;
    for (int s = 1; s < SOFT_STAGES; s++) begin
      soft_tag[s] <= soft_tag[s-1];
    end
    if (soft_valid) begin
      step_tag <= epoch;
    end
    if (survivor_write) begin
      survivor_tag[written_steps[SURVIVOR_ADDR_W-1:0]] <= step_tag;
    end
    if (due) begin
      queue_tag <= epoch;
    end
    if (take_queue) begin
      trace_tag <= queue_tag;
    end
    byte_tag <= trace_tag;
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
  assert property (pair_valid && !clear ##1 !clear [* 10] |-> soft_valid);

  // traceback, a step written as many words back shares the address of the word written now
  a_queue_free :
  assert property (due |-> !queue_valid || take_queue);
  a_read_written :
  assert property (reading |-> read_step < written_steps);
  a_read_not_overwritten :
  assert property (reading |-> written_steps - read_step < PAY_STEP_W'(SURVIVOR_WORDS));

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

  // no output of an earlier operation
  a_half_current :
  assert property (done_s7 && !clear && !arm
                   |-> !acc_stale && !take_stale && (!half_s7 || !half0_stale));
  a_pair_current :
  assert property (pair_valid |-> pair_tag == epoch);
  a_soft_current :
  assert property (soft_valid |-> soft_tag[SOFT_STAGES-1] == epoch);
  a_survivor_current :
  assert property (reading && !clear |-> survivor_tag[read_step[SURVIVOR_ADDR_W-1:0]] == epoch);
  a_byte_current :
  assert property (vit_byte_valid || dem_ctl_result.valid |-> byte_tag == epoch);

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
    .written_steps (u_vit.step),
    .take_any      (|u_comb.take),
    .arm           (u_comb.arm),
    .done_s7       (u_comb.done_s7),
    .half_s7       (u_comb.half_s7),
    .survivor_write(u_vit.acs_last),
    .vit_byte_valid(vit_byte_valid)
);
