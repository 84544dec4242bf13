module itc_sts_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input rx_cfg_t     ctl_rx_cfg,
    input tx_cfg_t     ctl_tx_cfg,
    input cmd_t        ctl_rx_cmd,
    input cmd_t        ctl_tx_cmd,
    input sts_key_t    ctl_sts_key,
    input logic        sfd_sts_match,
    input fpd_result_t fpd_unit_result,
    input fpd_result_t fpd_sts_result,
    input logic        acq_sts_take,
    input logic        tx_sts_take,

    input sts_code_t   sts_acq_code,
    input sts_code_t   sts_tx_code,
    input sts_result_t sts_ctl_result,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic tx_grant,
    input logic rx_grant,
    input logic core_done,
    input logic core_owner_tx,
    input logic check_start,
    input logic preamble_seen
);

  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned CHECK_STAGES = 3;

  logic                    check_enable;
  logic                    released;
  logic                    rx_running;
  logic                    tx_running;
  logic                    rx_first_pending;
  logic [STS_BLOCKS_W-1:0] rx_taken;
  logic [STS_BLOCKS_W-1:0] tx_taken;

  // operation tags
  // a start of one direction also ends the channel of the other
  logic                    tx_begin;
  logic                    rx_begin;
  logic [     EPOCH_W-1:0] rx_epoch;
  logic [     EPOCH_W-1:0] tx_epoch;
  logic [     EPOCH_W-1:0] check_epoch;
  logic [     EPOCH_W-1:0] job_tag;
  logic [     EPOCH_W-1:0] acq_code_tag;
  logic [     EPOCH_W-1:0] tx_code_tag;
  logic [     EPOCH_W-1:0] preamble_tag;
  logic [     EPOCH_W-1:0] check_tag        [CHECK_STAGES];

  default clocking @(posedge clk);
  endclocking

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else begin
      released <= 1'b1;
    end
  end

  // rst_n gates the checks as well, because a synchronized reset that is already low at time 0
  // never falls, so the flop keeps its random start value until the first edge
  assign check_enable = rst_n && released;

  default disable iff (!check_enable);

  // port operations and taken blocks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_running       <= 1'b0;
      rx_first_pending <= 1'b0;
      rx_taken         <= '0;
    end else if (ctl_rx_cmd.abort || (ctl_tx_cmd.start && !ctl_tx_cmd.abort)) begin
      rx_running       <= 1'b0;
      rx_first_pending <= 1'b0;
    end else if (ctl_rx_cmd.start) begin
      rx_running       <= 1'b1;
      rx_first_pending <= ctl_rx_cfg.sts.blocks != '0;
      rx_taken         <= '0;
    end else if (acq_sts_take) begin
      rx_first_pending <= 1'b0;
      rx_taken         <= rx_taken + STS_BLOCKS_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_running <= 1'b0;
      tx_taken   <= '0;
    end else if (ctl_tx_cmd.abort || (ctl_rx_cmd.start && !ctl_rx_cmd.abort)) begin
      tx_running <= 1'b0;
    end else if (ctl_tx_cmd.start) begin
      tx_running <= 1'b1;
      tx_taken   <= '0;
    end else if (tx_sts_take) begin
      tx_taken <= tx_taken + STS_BLOCKS_W'(1);
    end
  end

  assign tx_begin = ctl_tx_cmd.start && !ctl_tx_cmd.abort;
  assign rx_begin = ctl_rx_cmd.start && !ctl_rx_cmd.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_epoch    <= '0;
      tx_epoch    <= '0;
      check_epoch <= '0;
    end else begin
      if (ctl_rx_cmd.start || ctl_rx_cmd.abort || tx_begin) begin
        rx_epoch <= rx_epoch + 1'b1;
      end
      if (ctl_tx_cmd.start || ctl_tx_cmd.abort || rx_begin) begin
        tx_epoch <= tx_epoch + 1'b1;
      end
      if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
        check_epoch <= check_epoch + 1'b1;
      end
    end
  end

  // tags of the core job, the buffered codes, the preamble offset and the check pipeline
  always_ff @(posedge clk) begin
    if (tx_grant || rx_grant) begin
      job_tag <= tx_grant ? tx_epoch : rx_epoch;
    end
    if (core_done && core_owner_tx) begin
      tx_code_tag <= job_tag;
    end
    if (core_done && !core_owner_tx) begin
      acq_code_tag <= job_tag;
    end
    if (fpd_unit_result.valid && !ctl_rx_cmd.start && !ctl_rx_cmd.abort) begin
      preamble_tag <= check_epoch;
    end
    check_tag[0] <= check_epoch;
    for (int s = 1; s < CHECK_STAGES; s++) begin
      check_tag[s] <= check_tag[s-1];
    end
  end

  // no output of an earlier operation
  a_job_current :
  assert property (core_done |-> job_tag == (core_owner_tx ? tx_epoch : rx_epoch));

  a_acq_code_current :
  assert property (sts_acq_code.valid |-> acq_code_tag == rx_epoch);

  a_tx_code_current :
  assert property (sts_tx_code.valid |-> tx_code_tag == tx_epoch);

  a_preamble_current :
  assert property (check_start && preamble_seen |-> preamble_tag == check_epoch);

  a_result_current :
  assert property (sts_ctl_result.valid |-> check_tag[CHECK_STAGES-1] == check_epoch);

  // code handshakes
  a_acq_take_valid :
  assert property (acq_sts_take |-> sts_acq_code.valid);

  a_tx_take_valid :
  assert property (tx_sts_take |-> sts_tx_code.valid);

  a_acq_code_order :
  assert property (sts_acq_code.valid |-> rx_running && sts_acq_code.block == rx_taken
                   && sts_acq_code.block < ctl_rx_cfg.sts.blocks);

  a_tx_code_order :
  assert property (sts_tx_code.valid |-> tx_running && sts_tx_code.block == tx_taken
                   && sts_tx_code.block < ctl_tx_cfg.sts.blocks);

  a_acq_code_held :
  assert property (sts_acq_code.valid && !acq_sts_take && !ctl_rx_cmd.start && !ctl_rx_cmd.abort
                   && !(ctl_tx_cmd.start && !ctl_tx_cmd.abort) |=> sts_acq_code.valid && $stable(
      sts_acq_code
  ));

  a_tx_code_held :
  assert property (sts_tx_code.valid && !tx_sts_take && !ctl_tx_cmd.start && !ctl_tx_cmd.abort
                   && !(ctl_rx_cmd.start && !ctl_rx_cmd.abort) |=> sts_tx_code.valid && $stable(
      sts_tx_code
  ));

  a_take_drops_valid :
  assert property (acq_sts_take |=> !sts_acq_code.valid);

  // block 0 is prepared well before the start-of-frame match
  a_first_code_at_match :
  assert property (sfd_sts_match && rx_first_pending |-> sts_acq_code.valid);

  // a transmit has no end at these ports, so only the receive key is checked
  a_key_stable_rx :
  assert property (rx_running && rx_taken < ctl_rx_cfg.sts.blocks && !ctl_rx_cmd.start |-> $stable(
      ctl_sts_key.rx_counter
  ) && $stable(
      ctl_sts_key.key
  ));

  // consistency result
  a_result_pulse :
  assert property (sts_ctl_result.valid |=> !sts_ctl_result.valid);

  a_result_follows_sequence :
  assert property (sts_ctl_result.valid |-> $past(fpd_sts_result.valid, 3));

  a_result_in_receive :
  assert property (sts_ctl_result.valid |-> rx_running);

endmodule

bind itc_sts itc_sts_chk u_itc_sts_chk (.*);
