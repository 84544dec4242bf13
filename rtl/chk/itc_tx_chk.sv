module itc_tx_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input tb_t     ctl_unit_tb,
    input tx_cfg_t ctl_tx_cfg,
    input cmd_t    ctl_tx_cmd,

    input sts_code_t   sts_tx_code,
    input logic        tx_sts_take,
    input tx_buf_req_t tx_ctl_buf,
    input tx_buf_rsp_t ctl_tx_buf,
    input logic        symbol_shift,
    input logic        symbol_valid,
    input logic        start_accept,
    input logic        fire,
    input logic        has_payload,

    input logic       [ LANES-1:0] tx_pulse_pos,
    input logic       [ LANES-1:0] tx_pulse_neg,
    input logic       [FINE_W-1:0] tx_fine_delay,
    input logic                    rf_tx_on,
    input tx_status_t              tx_ctl_status
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CHIP_UNITS = CHIP_NS * UNITS_PER_NS;
  localparam tb_t TB_STEP_TIME = tb_t'(TB_STEP);
  localparam tb_t LEAD_TIME = tb_t'(TB_STEP * TX_LEAD_CYCLES);

  logic [     LANES-1:0] pulses;
  logic [CODE_LEN_W-1:0] first_chip;
  logic                  code_nonzero;
  tb_t                   tb_previous;
  logic                  tb_previous_valid;
  logic                  tb_stepped;
  logic                  frame_stepped;
  logic                  first_pending;
  tb_t                   first_expected;
  tb_t                   first_seen;

  logic                  check_enable;
  logic                  released;

  localparam int unsigned OPERATION_W = 8;

  logic [OPERATION_W-1:0] operation;
  logic [OPERATION_W-1:0] fired_operation;
  logic [OPERATION_W-1:0] payload_operation;

  assign pulses = tx_pulse_pos | tx_pulse_neg;

  // first nonzero code chip
  always_comb begin
    first_chip   = '0;
    code_nonzero = 1'b0;
    for (int k = CODE_LEN_MAX - 1; k >= 0; k--) begin
      if ((ctl_tx_cfg.code.pos[k] != ctl_tx_cfg.code.neg[k])
          && CODE_LEN_W'(k) < ctl_tx_cfg.code.len) begin
        first_chip   = CODE_LEN_W'(k);
        code_nonzero = 1'b1;
      end
    end
  end

  // timebase continuity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_previous       <= '0;
      tb_previous_valid <= 1'b0;
    end else begin
      tb_previous       <= ctl_unit_tb;
      tb_previous_valid <= 1'b1;
    end
  end

  assign tb_stepped = tb_previous_valid && ctl_unit_tb != tb_previous + TB_STEP_TIME;

  // expected first pulse time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending  <= 1'b0;
      frame_stepped  <= 1'b0;
      first_expected <= '0;
    end else if (ctl_tx_cmd.start && !ctl_tx_cmd.abort && !tx_ctl_status.busy) begin
      first_pending <= 1'b1;
      frame_stepped <= 1'b0;
      if (ctl_tx_cmd.when == WHEN_TIME) begin
        first_expected <= ctl_tx_cmd.time_at;
      end else begin
        first_expected <= ctl_unit_tb + TB_STEP_TIME + TB_STEP_TIME + LEAD_TIME
            + tb_t'(first_chip) * tb_t'(CHIP_UNITS);
      end
    end else if (ctl_tx_cmd.abort || pulses != '0 || tx_ctl_status.late) begin
      first_pending <= 1'b0;
    end else if (tb_stepped) begin
      frame_stepped <= 1'b1;
    end
  end

  always_comb begin
    first_seen = ctl_unit_tb + TB_STEP_TIME + tb_t'(tx_fine_delay);
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (pulses[lane]) begin
        first_seen = ctl_unit_tb + TB_STEP_TIME + tb_t'(lane * UNITS_PER_NS) + tb_t'(tx_fine_delay);
      end
    end
  end

  // every accepted start and every abort opens a new operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation         <= '0;
      fired_operation   <= '1;
      payload_operation <= '1;
    end else begin
      if (start_accept || ctl_tx_cmd.abort) begin
        operation <= operation + 1'b1;
      end
      if (fire) begin
        fired_operation <= operation;
      end
      if (start_accept && has_payload) begin
        payload_operation <= operation + 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  // checks run from the first edge after reset release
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

  // slots
  a_slot_ternary :
  assert property ((tx_pulse_pos & tx_pulse_neg) == '0);

  a_one_chip_per_cycle :
  assert property ($onehot0(pulses));

  a_pulse_needs_enable :
  assert property (pulses != '0 |-> rf_tx_on && tx_ctl_status.busy);

  a_fine_delay_frame :
  assert property (rf_tx_on && $past(rf_tx_on) |-> $stable(tx_fine_delay));

  // first pulse on the programmed time, unless the timebase stepped
  a_first_pulse_time :
  assert property (first_pending && pulses != '0 && !frame_stepped && !tb_stepped
                   |-> first_seen == first_expected);

  // status pulses
  a_done_pulse :
  assert property (tx_ctl_status.done |=> !tx_ctl_status.done);

  a_late_pulse :
  assert property (tx_ctl_status.late |=> !tx_ctl_status.late);

  a_late_or_done :
  assert property (!(tx_ctl_status.late && tx_ctl_status.done));

  a_timestamp_with_done :
  assert property (tx_ctl_status.ts_valid == tx_ctl_status.done);

  a_timestamp_delay :
  assert property (tx_ctl_status.ts_valid |-> tx_ctl_status.timestamp - tx_ctl_status.marker_time
                   == tb_t'(ctl_tx_cfg.ant_delay));

  a_late_sends_nothing :
  assert property (tx_ctl_status.late |-> pulses == '0 && !rf_tx_on);

  a_busy_ends :
  assert property ($fell(
      tx_ctl_status.busy
  ) |-> tx_ctl_status.done || tx_ctl_status.late || $past(
      ctl_tx_cmd.abort
  ));

  a_abort_quiet :
  assert property (ctl_tx_cmd.abort |=> pulses == '0 && !rf_tx_on && !tx_ctl_status.busy
                   && !tx_ctl_status.done && !tx_ctl_status.late);

  // commands from control
  a_start_idle :
  assert property (ctl_tx_cmd.start && !ctl_tx_cmd.abort |-> !tx_ctl_status.busy);

  a_start_when :
  assert property (ctl_tx_cmd.start |-> ctl_tx_cmd.when != WHEN_SYNC);

  a_start_config :
  assert property (ctl_tx_cmd.start |-> code_nonzero
                   && ctl_tx_cfg.code.len >= CODE_LEN_W'(CODE_LEN_MIN)
                   && ctl_tx_cfg.npre >= NPRE_W'(NPRE_MIN)
                   && ctl_tx_cfg.sfd.len >= SFD_LEN_W'(SFD_LEN_MIN)
                   && ctl_tx_cfg.sfd.len <= SFD_LEN_W'(SFD_LEN_MAX));

  a_start_layout :
  assert property (ctl_tx_cmd.start && ctl_tx_cfg.pay.sym_ns != '0 |->
                   ctl_tx_cfg.pay.burst != '0 && ctl_tx_cfg.pay.burst <= BURST_W'(BURST_MAX)
                   && 32'(ctl_tx_cfg.pay.sym_ns >> 1) >= 32'(ctl_tx_cfg.pay.burst) * CHIP_NS
                   && 32'(ctl_tx_cfg.pay.gap_ns)
                      >= 32'(ctl_tx_cfg.sts.blocks) * 32'(ctl_tx_cfg.code.len) * CHIP_NS);

  a_start_blocks :
  assert property (ctl_tx_cmd.start |-> ctl_tx_cfg.sts.blocks <= STS_BLOCKS_W'(STS_BLOCKS_MAX));

  // sequence code and payload symbols are ready when the sequencer needs them
  a_take_valid :
  assert property (tx_sts_take |-> sts_tx_code.valid);

  a_symbol_ready :
  assert property (symbol_shift |-> symbol_valid);

  // no output of an earlier frame
  // the encoder works only for a payload frame
  a_pulses_current :
  assert property (pulses != '0 |-> fired_operation == operation);

  a_status_current :
  assert property (tx_ctl_status.done || tx_sts_take |-> fired_operation == operation);

  a_encoder_current :
  assert property (symbol_valid || tx_ctl_buf.req |-> payload_operation == operation);

  // TX_BUF reads
  a_buf_index :
  assert property (tx_ctl_buf.req |-> tx_ctl_buf.index < ctl_tx_cfg.pay.bytes);

  a_buf_answer :
  assert property (tx_ctl_buf.req |=> ctl_tx_buf.valid);

  a_config_stable :
  assert property (tx_ctl_status.busy |-> $stable(ctl_tx_cfg));

  // the sequencer needs four cycles between the decision and the slots
  if (TX_LEAD_CYCLES < 4) begin : g_lead_check
    $error("TX_LEAD_CYCLES must be at least 4");
  end

endmodule

bind itc_tx itc_tx_chk u_itc_tx_chk (.*);
