module itc_ctl_seq
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tb_t  tb_time,
    input logic tb_sync,

    input ctl_cmd_t              reg_seq_cmd,
    input tb_t                   reg_seq_start_time,
    input logic     [WORD_W-1:0] reg_seq_turn_delay,
    input rx_cfg_t               reg_stg_rx_cfg,
    input tx_cfg_t               reg_stg_tx_cfg,
    input led_cfg_t              reg_stg_led_cfg,
    input logic                  chk_seq_rx_ok,
    input logic                  chk_seq_tx_ok,
    input logic                  chk_seq_led_ok,
    input logic                  key_seq_rx_ok,
    input logic                  key_seq_tx_ok,
    input logic                  key_seq_turn_ok,

    input logic                 rxin_ctl_gap,
    input logic                 acq_ctl_detect,
    input logic                 cir_ctl_acc_done,
    input logic [ACC_SYM_W-1:0] cir_ctl_acc_count,
    input logic                 fpd_ctl_valid,
    input logic                 sfd_ctl_match,
    input logic                 sfd_ctl_valid,
    input logic                 sfd_ctl_cir_short,
    input logic                 tx_ctl_done,
    input logic                 tx_ctl_late,
    input logic                 tx_ctl_ts_valid,
    input tb_t                  tx_ctl_marker_time,
    input logic                 led_ctl_valid,
    input logic                 led_ctl_late,
    input logic                 sts_ctl_valid,
    input logic                 sts_ctl_consistent,
    input logic                 dem_ctl_valid,
    input logic                 dem_ctl_crc_ok,
    input logic                 dem_ctl_byte_valid,

    output tb_t      ctl_unit_tb,
    output rx_cfg_t  ctl_rx_cfg,
    output tx_cfg_t  ctl_tx_cfg,
    output led_cfg_t ctl_led_cfg,
    output cmd_t     ctl_rx_cmd,
    output cmd_t     ctl_tx_cmd,
    output cmd_t     ctl_led_cmd,
    output logic     rf_rx_on,

    output logic [ WORD_W-1:0] seq_reg_status_set,
    output logic [ WORD_W-1:0] seq_reg_state,
    output logic               seq_key_load,
    output logic               seq_key_rx_range,
    output logic               seq_buf_rx_write,
    output logic               seq_buf_rx_clear,
    output logic               seq_res_fpd_take,
    output logic               seq_res_rx_commit,
    output logic               seq_res_sts_commit,
    output logic               seq_res_pay_commit,
    output logic [FRAME_W-1:0] seq_res_rx_frame,
    output logic               seq_res_rx_invalid,
    output logic               seq_res_tx_commit,
    output logic [FRAME_W-1:0] seq_res_tx_frame,
    output logic               seq_res_led_commit,
    output logic [FRAME_W-1:0] seq_res_led_frame
);

  localparam int unsigned STATE_OP_LSB = 0;
  localparam int unsigned STATE_WAIT_BIT = 3;
  localparam int unsigned STATE_PHASE_LSB = 4;
  localparam int unsigned STATE_FRAME_LSB = 16;

  // timebase
  tb_t                    tb_q;
  logic                   tb_seen_q;
  tb_t                    tb_expected;
  logic                   tb_jump;

  // pending start
  logic                   pend_q;
  op_e                    pend_op_q;
  when_e                  pend_when_q;
  tb_t                    pend_time_q;
  tb_t                    pend_remaining;
  logic                   pend_time_reached;
  logic                   pend_trigger;
  logic                   fire;
  logic                   fire_rx;
  logic                   fire_tx;
  logic                   fire_led;

  // operations
  logic                   rx_run_q;
  logic                   tx_run_q;
  logic                   led_run_q;
  logic                   turn_q;
  logic   [   WORD_W-1:0] turn_delay_q;
  logic   [  FRAME_W-1:0] frame_q;
  logic   [  FRAME_W-1:0] rx_frame_q;
  logic   [  FRAME_W-1:0] tx_frame_q;
  logic   [  FRAME_W-1:0] led_frame_q;
  phase_e                 phase_q;
  phase_e                 phase_next;

  // receive progress
  logic                   detected_q;
  logic                   matched_q;
  logic                   acc_done_q;
  logic                   fpd_done_q;
  logic                   ts_done_q;
  logic                   sts_done_q;
  logic                   pay_done_q;
  logic                   rx_invalid_q;
  logic                   need_sts;
  logic                   need_pay;
  logic   [TIMEOUT_W-1:0] run_count_q;
  logic   [TIMEOUT_W-1:0] sfd_count_q;

  // commands
  logic                   busy;
  logic                   cmd_start;
  logic                   cmd_abort;
  logic                   cfg_ok;
  logic                   accept;
  logic                   refuse_busy;
  logic                   refuse_cfg;
  logic                   load_rx;

  // events
  logic                   rx_detect;
  logic                   rx_result;
  logic                   rx_commit;
  logic                   sts_commit;
  logic                   pay_commit;
  logic                   rx_finish;
  logic                   rx_short;
  logic                   rx_gap;
  logic                   pre_expire;
  logic                   sfd_expire;
  logic                   frame_expire;
  logic                   rx_error;
  logic                   tx_marker;
  logic                   tx_finish;
  logic                   tx_error;
  logic                   led_finish;
  logic                   led_error;
  logic                   stop_all;
  logic                   rx_end;
  logic                   tx_end;
  logic                   led_end;
  logic                   pend_cancel;
  logic                   turn_arm;
  logic                   running;

  // timebase register and continuity check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_q      <= '0;
      tb_seen_q <= 1'b0;
    end else begin
      tb_q      <= tb_time;
      tb_seen_q <= 1'b1;
    end
  end

  assign ctl_unit_tb = tb_q;
  assign tb_expected = tb_q + TB_W'(TB_STEP);
  assign tb_jump     = tb_seen_q && !tb_sync && tb_time != tb_expected;

  // commands, judged against the state at the start of the cycle
  assign busy        = pend_q || rx_run_q || tx_run_q || led_run_q;
  assign cmd_start   = reg_seq_cmd.valid && reg_seq_cmd.op inside {OP_RX, OP_TX, OP_LISTEN};
  assign cmd_abort   = reg_seq_cmd.valid && reg_seq_cmd.op == OP_ABORT;

  always_comb begin
    unique case (reg_seq_cmd.op)
      OP_RX:     cfg_ok = chk_seq_rx_ok && key_seq_rx_ok;
      OP_TX: begin
        cfg_ok = chk_seq_tx_ok && (reg_seq_cmd.turn ? chk_seq_rx_ok && key_seq_turn_ok
                                                    : key_seq_tx_ok);
      end
      OP_LISTEN: cfg_ok = chk_seq_led_ok;
      default:   cfg_ok = 1'b0;
    endcase
  end

  assign accept = cmd_start && !busy && cfg_ok;
  assign refuse_busy = cmd_start && busy;
  assign refuse_cfg = cmd_start && !busy && !cfg_ok;
  assign load_rx     = accept && (reg_seq_cmd.op == OP_RX
                               || (reg_seq_cmd.op == OP_TX && reg_seq_cmd.turn));
  assign seq_key_load = accept && reg_seq_cmd.op inside {OP_RX, OP_TX};
  assign seq_key_rx_range = load_rx;

  // receive events; each group is taken once, on its first report
  assign need_sts = ctl_rx_cfg.sts.blocks != '0;
  assign need_pay = ctl_rx_cfg.pay.sym_ns != '0;
  assign rx_detect = rx_run_q && acq_ctl_detect && !detected_q;
  assign rx_result = rx_run_q && sfd_ctl_valid && !ts_done_q;
  assign rx_commit = rx_result && !sfd_ctl_cir_short;
  assign rx_short = rx_result && sfd_ctl_cir_short;
  assign sts_commit = rx_run_q && need_sts && sts_ctl_valid && !sts_done_q;
  assign pay_commit = rx_run_q && need_pay && dem_ctl_valid && !pay_done_q;
  assign rx_finish = rx_run_q && (ts_done_q || rx_commit)
                  && (!need_sts || sts_done_q || sts_commit)
                  && (!need_pay || pay_done_q || pay_commit);
  assign rx_gap = rx_run_q && rxin_ctl_gap;

  // a timeout loses against its own event in the same cycle
  assign pre_expire   = rx_run_q && ctl_rx_cfg.pre_timeout != '0 && !detected_q && !acq_ctl_detect
                     && run_count_q == ctl_rx_cfg.pre_timeout;
  assign sfd_expire   = rx_run_q && ctl_rx_cfg.sfd_timeout != '0 && detected_q && !matched_q
                     && !sfd_ctl_match && !rx_short && sfd_count_q == ctl_rx_cfg.sfd_timeout;
  assign frame_expire = rx_run_q && ctl_rx_cfg.frame_timeout != '0 && !rx_finish && !rx_short
                     && run_count_q == ctl_rx_cfg.frame_timeout;
  assign rx_error = rx_gap || pre_expire || sfd_expire || frame_expire || rx_short;

  // transmit and listen events
  assign tx_marker = tx_run_q && tx_ctl_ts_valid;
  assign tx_finish = tx_run_q && tx_ctl_done;
  assign tx_error = tx_run_q && tx_ctl_late;
  assign led_finish = led_run_q && led_ctl_valid;
  assign led_error = led_run_q && led_ctl_late;

  // ends
  assign stop_all = busy && (cmd_abort || tb_jump || rx_error || tx_error || led_error);
  assign rx_end = rx_run_q && (stop_all || rx_finish);
  assign tx_end = tx_run_q && (stop_all || tx_finish);
  assign led_end = led_run_q && (stop_all || led_finish);
  assign pend_cancel = pend_q && stop_all;
  assign turn_arm = turn_q && tx_marker && !stop_all;
  assign running = rx_run_q || tx_run_q || led_run_q;

  // start trigger; a receive time already passed opens the window at once
  assign pend_remaining = pend_time_q - tb_time;
  assign pend_time_reached = pend_remaining[TB_W-1] || pend_remaining < TB_W'(TB_STEP);

  always_comb begin
    if (pend_when_q == WHEN_SYNC) begin
      pend_trigger = tb_sync;
    end else if (pend_when_q == WHEN_TIME && pend_op_q == OP_RX) begin
      pend_trigger = pend_time_reached;
    end else begin
      pend_trigger = 1'b1;
    end
  end

  assign fire     = pend_q && pend_trigger && !stop_all;
  assign fire_rx  = fire && pend_op_q == OP_RX;
  assign fire_tx  = fire && pend_op_q == OP_TX;
  assign fire_led = fire && pend_op_q == OP_LISTEN;

  // pending start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= 1'b0;
      pend_op_q   <= OP_NONE;
      pend_when_q <= WHEN_NOW;
      pend_time_q <= '0;
    end else if (accept) begin
      pend_q      <= 1'b1;
      pend_op_q   <= reg_seq_cmd.op;
      pend_when_q <= reg_seq_cmd.when;
      pend_time_q <= reg_seq_start_time;
    end else if (turn_arm) begin
      pend_q      <= 1'b1;
      pend_op_q   <= OP_RX;
      pend_when_q <= WHEN_TIME;
      pend_time_q <= tx_ctl_marker_time + TB_W'(turn_delay_q);
    end else if (fire || pend_cancel) begin
      pend_q <= 1'b0;
    end
  end

  // turnaround
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q       <= 1'b0;
      turn_delay_q <= '0;
    end else if (accept) begin
      turn_q       <= reg_seq_cmd.op == OP_TX && reg_seq_cmd.turn;
      turn_delay_q <= reg_seq_turn_delay;
    end else if (turn_arm || tx_end) begin
      turn_q <= 1'b0;
    end
  end

  // operations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_run_q  <= 1'b0;
      tx_run_q  <= 1'b0;
      led_run_q <= 1'b0;
    end else if (fire || rx_end || tx_end || led_end) begin
      rx_run_q  <= fire_rx || (rx_run_q && !rx_end);
      tx_run_q  <= fire_tx || (tx_run_q && !tx_end);
      led_run_q <= fire_led || (led_run_q && !led_end);
    end
  end

  // frame numbers count accepted starts and turnaround receives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (accept || turn_arm) begin
      frame_q <= frame_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_frame_q  <= '0;
      tx_frame_q  <= '0;
      led_frame_q <= '0;
    end else if (fire) begin
      if (fire_rx) begin
        rx_frame_q <= frame_q;
      end
      if (fire_tx) begin
        tx_frame_q <= frame_q;
      end
      if (fire_led) begin
        led_frame_q <= frame_q;
      end
    end
  end

  // active configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_rx_cfg <= '0;
    end else if (load_rx) begin
      ctl_rx_cfg <= reg_stg_rx_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_tx_cfg <= '0;
    end else if (accept && reg_seq_cmd.op == OP_TX) begin
      ctl_tx_cfg <= reg_stg_tx_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_led_cfg <= '0;
    end else if (accept && reg_seq_cmd.op == OP_LISTEN) begin
      ctl_led_cfg <= reg_stg_led_cfg;
    end
  end

  // receive progress and timeout counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detected_q   <= 1'b0;
      matched_q    <= 1'b0;
      acc_done_q   <= 1'b0;
      fpd_done_q   <= 1'b0;
      ts_done_q    <= 1'b0;
      sts_done_q   <= 1'b0;
      pay_done_q   <= 1'b0;
      rx_invalid_q <= 1'b0;
    end else if (fire_rx) begin
      detected_q   <= 1'b0;
      matched_q    <= 1'b0;
      acc_done_q   <= 1'b0;
      fpd_done_q   <= 1'b0;
      ts_done_q    <= 1'b0;
      sts_done_q   <= 1'b0;
      pay_done_q   <= 1'b0;
      rx_invalid_q <= 1'b0;
    end else if (rx_run_q) begin
      detected_q   <= detected_q || acq_ctl_detect;
      matched_q    <= matched_q || sfd_ctl_match;
      acc_done_q   <= acc_done_q || cir_ctl_acc_done;
      fpd_done_q   <= fpd_done_q || fpd_ctl_valid;
      ts_done_q    <= ts_done_q || rx_commit;
      sts_done_q   <= sts_done_q || sts_commit;
      pay_done_q   <= pay_done_q || pay_commit;
      rx_invalid_q <= rx_invalid_q || tb_sync;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count_q <= '0;
      sfd_count_q <= '0;
    end else if (fire_rx || rx_run_q) begin
      run_count_q <= fire_rx ? '0 : run_count_q + 1'b1;
      sfd_count_q <= rx_detect ? TIMEOUT_W'(1) : sfd_count_q + 1'b1;
    end
  end

  // receive phase, frozen where an error or abort stopped it
  always_comb begin
    phase_next = phase_q;
    if (rx_finish) begin
      phase_next = PHASE_DONE;
    end else if (ts_done_q || rx_commit) begin
      phase_next = PHASE_GROUPS;
    end else if (fpd_done_q || fpd_ctl_valid) begin
      phase_next = PHASE_SOF;
    end else if (acc_done_q || cir_ctl_acc_done) begin
      phase_next = PHASE_FIRST_PATH;
    end else if (detected_q || acq_ctl_detect) begin
      phase_next = cir_ctl_acc_count != '0 ? PHASE_ACCUMULATE : PHASE_SEED;
    end else begin
      phase_next = PHASE_SEARCH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else if (accept) begin
      phase_q <= PHASE_IDLE;
    end else if (fire_rx) begin
      phase_q <= PHASE_SEARCH;
    end else if (rx_run_q && (rx_commit || rx_finish || !stop_all)) begin
      phase_q <= phase_next;
    end
  end

  // unit commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_rx_cmd  <= '0;
      ctl_tx_cmd  <= '0;
      ctl_led_cmd <= '0;
    end else begin
      ctl_rx_cmd.start  <= fire_rx;
      ctl_rx_cmd.abort  <= rx_end;
      ctl_tx_cmd.start  <= fire_tx;
      ctl_tx_cmd.abort  <= tx_run_q && stop_all;
      ctl_led_cmd.start <= fire_led;
      ctl_led_cmd.abort <= led_run_q && stop_all;
      if (fire) begin
        ctl_rx_cmd.when     <= WHEN_NOW;
        ctl_rx_cmd.time_at  <= pend_time_q;
        ctl_tx_cmd.when     <= pend_when_q == WHEN_TIME ? WHEN_TIME : WHEN_NOW;
        ctl_tx_cmd.time_at  <= pend_time_q;
        ctl_led_cmd.when    <= pend_when_q == WHEN_TIME ? WHEN_TIME : WHEN_NOW;
        ctl_led_cmd.time_at <= pend_time_q;
      end
    end
  end

  assign rf_rx_on = rx_run_q;

  // status events
  always_comb begin
    seq_reg_status_set                   = '0;
    seq_reg_status_set[ST_RX_TS]         = rx_commit;
    seq_reg_status_set[ST_RX_STS]        = sts_commit;
    seq_reg_status_set[ST_RX_PAYLOAD]    = pay_commit;
    seq_reg_status_set[ST_STS_FAIL]      = sts_commit && !sts_ctl_consistent;
    seq_reg_status_set[ST_CRC_FAIL]      = pay_commit && !dem_ctl_crc_ok;
    seq_reg_status_set[ST_TX_DONE]       = tx_finish;
    seq_reg_status_set[ST_LISTEN_DONE]   = led_finish;
    seq_reg_status_set[ST_OP_END]        = rx_end || tx_end || led_end || pend_cancel;
    seq_reg_status_set[ST_BUSY]          = refuse_busy;
    seq_reg_status_set[ST_TS_INVALID]    = running && tb_sync;
    seq_reg_status_set[ST_ADC_GAP]       = rx_gap;
    seq_reg_status_set[ST_PRE_TIMEOUT]   = pre_expire;
    seq_reg_status_set[ST_SFD_TIMEOUT]   = sfd_expire;
    seq_reg_status_set[ST_FRAME_TIMEOUT] = frame_expire;
    seq_reg_status_set[ST_CIR_SHORT]     = rx_short;
    seq_reg_status_set[ST_TX_LATE]       = tx_error;
    seq_reg_status_set[ST_TB_JUMP]       = tb_jump;
    seq_reg_status_set[ST_CFG_ERR]       = refuse_cfg;
    seq_reg_status_set[ST_ABORTED]       = cmd_abort && busy;
    seq_reg_status_set[ST_LISTEN_LATE]   = led_error;
  end

  // state readback
  always_comb begin
    seq_reg_state = '0;
    if (rx_run_q) begin
      seq_reg_state[STATE_OP_LSB+:3] = OP_RX;
    end else if (tx_run_q) begin
      seq_reg_state[STATE_OP_LSB+:3] = OP_TX;
    end else if (led_run_q) begin
      seq_reg_state[STATE_OP_LSB+:3] = OP_LISTEN;
    end else if (pend_q) begin
      seq_reg_state[STATE_OP_LSB+:3] = pend_op_q;
      seq_reg_state[STATE_WAIT_BIT]  = 1'b1;
    end
    seq_reg_state[STATE_PHASE_LSB+:4]       = phase_q;
    seq_reg_state[STATE_FRAME_LSB+:FRAME_W] = frame_q;
  end

  // result commits
  assign seq_res_fpd_take   = rx_run_q && fpd_ctl_valid;
  assign seq_res_rx_commit  = rx_commit;
  assign seq_res_sts_commit = sts_commit;
  assign seq_res_pay_commit = pay_commit;
  assign seq_buf_rx_write   = rx_run_q && need_pay && dem_ctl_byte_valid;
  // an unfinished payload is cleared with the abort pulse, when no decoded byte can land any more
  assign seq_buf_rx_clear   = need_pay && (ctl_rx_cmd.start || (ctl_rx_cmd.abort && !pay_done_q));
  assign seq_res_rx_frame   = rx_frame_q;
  assign seq_res_rx_invalid = rx_invalid_q || tb_sync;
  assign seq_res_tx_commit  = tx_marker;
  assign seq_res_tx_frame   = tx_frame_q;
  assign seq_res_led_commit = led_finish;
  assign seq_res_led_frame  = led_frame_q;

endmodule
