module itc_ctl_chk
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    // checks read single fields of the buses
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                               clk,
    input logic                               rst_n,
    input tb_t                                tb_time,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic         [APB_ADDR_W-1:0]      paddr,
    input logic         [APB_DATA_W-1:0]      pwdata,
    input logic         [APB_DATA_W-1:0]      prdata,
    input logic                               pready,
    input logic                               pslverr,
    input logic                               irq,
    input logic                               rf_rx_on,
    input tb_t                                ctl_unit_tb,
    input rx_cfg_t                            ctl_rx_cfg,
    input tx_cfg_t                            ctl_tx_cfg,
    input led_cfg_t                           ctl_led_cfg,
    input cmd_t                               ctl_rx_cmd,
    input cmd_t                               ctl_tx_cmd,
    input cmd_t                               ctl_led_cmd,
    input cir_apb_req_t                       ctl_cir_rd,
    input led_rd_req_t                        ctl_led_rd,
    input sts_key_t                           ctl_sts_key,
    input tx_buf_req_t                        tx_ctl_buf,
    input tx_buf_rsp_t                        ctl_tx_buf,
    input tx_status_t                         tx_ctl_status,
    input led_result_t                        led_ctl_result,
    input logic         [ BUF_BYTES-1:0][7:0] rx_bytes,
    input logic         [       AES_W:0]      mark_q,
    input logic                               key_clear,
    input logic         [    WORD_W-1:0]      status_q,
    input logic         [    WORD_W-1:0]      irq_en_q,
    input logic                               rx_run_q,
    input logic                               tx_run_q,
    input logic                               led_run_q,
    input logic                               pend_q,
    input when_e                              pend_when_q,
    input logic                               fire_rx,
    input logic                               fire_tx,
    input logic                               fire_led,
    input logic                               seq_res_fpd_take,
    input logic                               seq_res_rx_commit,
    input logic                               seq_res_sts_commit,
    input logic                               seq_res_pay_commit,
    input logic                               seq_res_tx_commit,
    input logic                               seq_res_led_commit,
    input logic         [    WORD_W-1:0]      seq_reg_status_set
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned OPERATION_W = 8;
  localparam int unsigned RESTART_CYCLES = 2;
  localparam int unsigned SINCE_W = 2;
  localparam int unsigned LED_DE_DELAY_MIN = 5;
  localparam int unsigned DLL_PROP_MIN = 2;
  localparam int unsigned DLL_RATE_MARGIN = 3;
  localparam logic [WORD_W-1:0] COMPLETION_BITS = (WORD_W'(1) << ST_RX_TS)
      | (WORD_W'(1) << ST_RX_STS) | (WORD_W'(1) << ST_RX_PAYLOAD) | (WORD_W'(1) << ST_TX_DONE)
      | (WORD_W'(1) << ST_LISTEN_DONE);
  localparam logic [WORD_W-1:0] STOP_BITS = (WORD_W'(1) << ST_ABORTED)
      | (WORD_W'(1) << ST_TB_JUMP) | (WORD_W'(1) << ST_ADC_GAP) | (WORD_W'(1) << ST_PRE_TIMEOUT)
      | (WORD_W'(1) << ST_SFD_TIMEOUT) | (WORD_W'(1) << ST_FRAME_TIMEOUT)
      | (WORD_W'(1) << ST_CIR_SHORT) | (WORD_W'(1) << ST_TX_LATE) | (WORD_W'(1) << ST_LISTEN_LATE);

  // pattern rule of the receive checks, window by window
  function automatic logic pattern_accepted(input sfd_cfg_t sfd);
    int   symbol [SFD_LEN_MAX];
    int   length;
    int   window;
    int   agree;
    logic step;
    length = int'(sfd.len);
    if (length > SFD_LEN_MAX) begin
      return 1'b0;
    end
    for (int m = 0; m < length; m++) begin
      symbol[m] = int'(sfd.pos[m] && !sfd.neg[m]) - int'(sfd.neg[m] && !sfd.pos[m]);
    end
    // preamble running into the pattern
    for (int j = 0; j < length; j++) begin
      agree = 0;
      step  = 1'b0;
      for (int m = 0; m < length; m++) begin
        window = (m < length - j) ? 1 : symbol[m-length+j];
        agree += int'(window == symbol[m]);
        step |= (window == 0) != (symbol[m] == 0);
      end
      if (agree + int'(step) >= int'(sfd.match_min)) begin
        return 1'b0;
      end
    end
    // pattern running into silence, one step off only on its pattern symbols
    for (int j = 1; j <= length; j++) begin
      agree = 0;
      step  = 1'b0;
      for (int m = 0; m < length; m++) begin
        window = (m < length - j) ? symbol[m+j] : 0;
        agree += int'(window == symbol[m]);
        step |= m < length - j && (window == 0) != (symbol[m] == 0);
      end
      if (agree + int'(step) >= int'(sfd.match_min)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // delay-lock loop gains of the receive checks
  function automatic logic dll_accepted(input logic [4:0] prop_shift, input logic [4:0] rate_shift,
                                        input logic [CODE_LEN_W-1:0] len);
    int prop;
    int rate;
    prop = int'(prop_shift);
    rate = int'(rate_shift);
    if (prop == 0 && rate == 0) begin
      return 1'b1;
    end
    if (prop < DLL_PROP_MIN) begin
      return 1'b0;
    end
    return rate == 0 || rate >= 2 * prop + $clog2(8 * int'(len)) + DLL_RATE_MARGIN;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic seen_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_cycle_q <= 1'b0;
    end else begin
      seen_cycle_q <= 1'b1;
    end
  end

  // completer side of the register port
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready);
  /* verilator lint_on SYNCASYNCNET */
  a_error_with_ready :
  assert property (pslverr |-> pready);
  a_ready_in_access :
  assert property (pready |-> psel && penable);
  a_error_reads_zero :
  assert property (pready && pslverr && !pwrite |-> prdata == '0);

  // requester rules the checks above rely on
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);
  a_access_held :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // window reads
  a_cir_req_pulse :
  assert property (ctl_cir_rd.req |=> !ctl_cir_rd.req);
  a_led_req_pulse :
  assert property (ctl_led_rd.req |=> !ctl_led_rd.req);
  a_one_window_req :
  assert property (!(ctl_cir_rd.req && ctl_led_rd.req));

  // commands are single pulses and never start and end together
  a_rx_start_pulse :
  assert property (ctl_rx_cmd.start |=> !ctl_rx_cmd.start);
  a_tx_start_pulse :
  assert property (ctl_tx_cmd.start |=> !ctl_tx_cmd.start);
  a_led_start_pulse :
  assert property (ctl_led_cmd.start |=> !ctl_led_cmd.start);
  a_rx_abort_pulse :
  assert property (ctl_rx_cmd.abort |=> !ctl_rx_cmd.abort);
  a_rx_start_alone :
  assert property (!(ctl_rx_cmd.start && ctl_rx_cmd.abort));
  a_tx_start_alone :
  assert property (!(ctl_tx_cmd.start && ctl_tx_cmd.abort));
  a_led_start_alone :
  assert property (!(ctl_led_cmd.start && ctl_led_cmd.abort));
  a_rx_when_now :
  assert property (ctl_rx_cmd.start |-> ctl_rx_cmd.when == WHEN_NOW);

  // active configuration holds from one cycle before start to the end
  a_rx_cfg_start :
  assert property (ctl_rx_cmd.start |-> $stable(ctl_rx_cfg));
  a_tx_cfg_start :
  assert property (ctl_tx_cmd.start |-> $stable(ctl_tx_cfg));
  a_led_cfg_start :
  assert property (ctl_led_cmd.start |-> $stable(ctl_led_cfg));
  a_rx_cfg_run :
  assert property (rx_run_q |=> $stable(ctl_rx_cfg));
  a_tx_cfg_run :
  assert property (tx_run_q |=> $stable(ctl_tx_cfg));
  a_led_cfg_run :
  assert property (led_run_q |=> $stable(ctl_led_cfg));
  a_key_start :
  assert property (ctl_rx_cmd.start || ctl_tx_cmd.start |-> $stable(ctl_sts_key));
  a_key_run :
  assert property (rx_run_q || tx_run_q |=> $stable(ctl_sts_key));

  // payload layout of an accepted start, gap in all 20 bits
  a_rx_gap_rule :
  assert property (ctl_rx_cmd.start && ctl_rx_cfg.pay.sym_ns != '0 |->
                   32'(ctl_rx_cfg.pay.gap_ns)
                   >= 32'(ctl_rx_cfg.sts.blocks) * 32'(ctl_rx_cfg.code.len) * CHIP_NS
                      + FP_LATENCY_NS);
  a_rx_silence_rule :
  assert property (ctl_rx_cmd.start && ctl_rx_cfg.pay.sym_ns != '0 |->
                   32'(ctl_rx_cfg.pay.gap_ns)
                   >= (32'(ctl_rx_cfg.sts.blocks) + 2) * 32'(ctl_rx_cfg.code.len) * CHIP_NS + 8);
  a_rx_spacing_rule :
  assert property (ctl_rx_cmd.start && ctl_rx_cfg.pay.sym_ns != '0 |->
                   32'(ctl_rx_cfg.pay.sym_ns)
                   >= 24 * 32'(ctl_rx_cfg.code.len) + 32 * (32'(ctl_rx_cfg.pay.burst) + 1));
  a_tx_silence_rule :
  assert property (ctl_tx_cmd.start && ctl_tx_cfg.pay.sym_ns != '0 |->
                   32'(ctl_tx_cfg.pay.gap_ns)
                   >= (32'(ctl_tx_cfg.sts.blocks) + 2) * 32'(ctl_tx_cfg.code.len) * CHIP_NS + 8);
  a_tx_spacing_rule :
  assert property (ctl_tx_cmd.start && ctl_tx_cfg.pay.sym_ns != '0 |->
                   32'(ctl_tx_cfg.pay.sym_ns)
                   >= 24 * 32'(ctl_tx_cfg.code.len) + 32 * (32'(ctl_tx_cfg.pay.burst) + 1));

  // the start-of-frame search never gets a pattern that silence or the preamble can match
  a_rx_pattern_rule :
  assert property (ctl_rx_cmd.start |-> pattern_accepted(ctl_rx_cfg.sfd));

  // every gain step decided before lock lands inside the accumulation
  a_rx_lock_rule :
  assert property (ctl_rx_cmd.start |->
                   int'(ctl_rx_cfg.cir.lock_symbols) + 2 <= int'(ctl_rx_cfg.cir.acc_symbols));

  // every receive runs its delay-lock loop at gains that keep it stable
  logic rx_dll_accepted;

  assign rx_dll_accepted = dll_accepted(
      ctl_rx_cfg.trk.dll_prop_shift, ctl_rx_cfg.trk.dll_rate_shift, ctl_rx_cfg.code.len
  );

  a_rx_dll_rule :
  assert property (ctl_rx_cmd.start |-> rx_dll_accepted);

  // a listen starts only with a de sample delay that every comparator model meets
  a_led_de_delay :
  assert property (ctl_led_cmd.start |-> int'(ctl_led_cfg.de_delay_ns) >= int'(LED_DE_DELAY_MIN));

  // counter mark only grows between clears
  a_mark_grows :
  assert property (seen_cycle_q && !$past(key_clear) |-> mark_q >= $past(mark_q));

  // transmit buffer port answers every request in the next cycle
  a_tx_buf_answer :
  assert property (tx_ctl_buf.req |=> ctl_tx_buf.valid);
  a_tx_buf_requested :
  assert property (seen_cycle_q && ctl_tx_buf.valid |-> $past(tx_ctl_buf.req));

  // RX_BUF is empty after the start of a receive with a payload and after every end of one
  // whose payload group did not commit
  logic rx_payload_committed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_payload_committed_q <= 1'b0;
    end else if (seq_res_pay_commit) begin
      rx_payload_committed_q <= 1'b1;
    end else if (ctl_rx_cmd.start) begin
      rx_payload_committed_q <= 1'b0;
    end
  end

  a_rx_buf_start_clear :
  assert property (ctl_rx_cmd.start && ctl_rx_cfg.pay.sym_ns != '0 |=> rx_bytes == '0);
  a_rx_buf_end_clear :
  assert property (ctl_rx_cmd.abort && ctl_rx_cfg.pay.sym_ns != '0 && !rx_payload_committed_q
                   |=> rx_bytes == '0);

  // receive enable follows start and end
  a_rx_on_start :
  assert property ($rose(rf_rx_on) |-> ctl_rx_cmd.start);
  a_rx_on_end :
  assert property (seen_cycle_q |-> ctl_rx_cmd.abort == $fell(rf_rx_on));

  // end of every operation and the spacing of the next start
  logic               stop_event;
  logic               rx_ts_seen_q;
  logic               rx_sts_seen_q;
  logic               rx_pay_seen_q;
  logic               rx_groups_done;
  logic               rx_ending;
  logic               rx_open_q;
  logic               tx_open_q;
  logic               led_open_q;
  logic               tx_reported;
  logic               led_reported;
  logic               tx_reported_q;
  logic               led_reported_q;
  logic [SINCE_W-1:0] since_abort_q;
  logic [SINCE_W-1:0] tx_since_end_q;
  logic [SINCE_W-1:0] led_since_end_q;
  logic               any_start;
  logic               any_abort;

  assign stop_event = (seq_reg_status_set & STOP_BITS) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ts_seen_q  <= 1'b0;
      rx_sts_seen_q <= 1'b0;
      rx_pay_seen_q <= 1'b0;
    end else if (ctl_rx_cmd.start) begin
      rx_ts_seen_q  <= seq_res_rx_commit;
      rx_sts_seen_q <= seq_res_sts_commit;
      rx_pay_seen_q <= seq_res_pay_commit;
    end else begin
      rx_ts_seen_q  <= rx_ts_seen_q || seq_res_rx_commit;
      rx_sts_seen_q <= rx_sts_seen_q || seq_res_sts_commit;
      rx_pay_seen_q <= rx_pay_seen_q || seq_res_pay_commit;
    end
  end

  // the flags of the earlier receive still show in the start cycle
  assign rx_groups_done = (rx_ts_seen_q && !ctl_rx_cmd.start || seq_res_rx_commit)
      && (ctl_rx_cfg.sts.blocks == '0 || rx_sts_seen_q && !ctl_rx_cmd.start || seq_res_sts_commit)
      && (ctl_rx_cfg.pay.sym_ns == '0 || rx_pay_seen_q && !ctl_rx_cmd.start || seq_res_pay_commit);
  assign rx_ending = rf_rx_on && (stop_event || rx_groups_done);

  // the unit's own end of a transmit or listen, counted from the cycle after its report
  assign tx_reported = tx_open_q && tx_ctl_status.done;
  assign led_reported = led_open_q && led_ctl_result.valid;
  assign any_start = ctl_rx_cmd.start || ctl_tx_cmd.start || ctl_led_cmd.start;
  assign any_abort = ctl_rx_cmd.abort || ctl_tx_cmd.abort || ctl_led_cmd.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open_q      <= 1'b0;
      tx_open_q      <= 1'b0;
      led_open_q     <= 1'b0;
      tx_reported_q  <= 1'b0;
      led_reported_q <= 1'b0;
    end else begin
      rx_open_q      <= (rx_open_q || ctl_rx_cmd.start) && !ctl_rx_cmd.abort;
      tx_open_q      <= (tx_open_q || ctl_tx_cmd.start) && !ctl_tx_cmd.abort && !tx_reported;
      led_open_q     <= (led_open_q || ctl_led_cmd.start) && !ctl_led_cmd.abort && !led_reported;
      tx_reported_q  <= tx_reported;
      led_reported_q <= led_reported;
    end
  end

  // cycles since the last abort, saturating; reset counts as an abort in its release cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_abort_q <= '0;
    end else if (any_abort) begin
      since_abort_q <= SINCE_W'(1);
    end else if (since_abort_q != '1) begin
      since_abort_q <= since_abort_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_since_end_q <= '0;
    end else if (ctl_tx_cmd.abort || tx_reported_q) begin
      tx_since_end_q <= SINCE_W'(1);
    end else if (tx_since_end_q != '1) begin
      tx_since_end_q <= tx_since_end_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_since_end_q <= '0;
    end else if (ctl_led_cmd.abort || led_reported_q) begin
      led_since_end_q <= SINCE_W'(1);
    end else if (led_since_end_q != '1) begin
      led_since_end_q <= led_since_end_q + 1'b1;
    end
  end

  // every receive end and every stopped transmit or listen is aborted in the next cycle
  a_rx_end_abort :
  assert property (rx_ending |=> ctl_rx_cmd.abort);
  a_rx_abort_cause :
  assert property (seen_cycle_q && ctl_rx_cmd.abort |-> $past(rx_ending));
  a_tx_stop_abort :
  assert property (tx_run_q && stop_event |=> ctl_tx_cmd.abort);
  a_tx_abort_cause :
  assert property (seen_cycle_q && ctl_tx_cmd.abort |-> $past(tx_run_q && stop_event));
  a_led_stop_abort :
  assert property (led_run_q && stop_event |=> ctl_led_cmd.abort);
  a_led_abort_cause :
  assert property (seen_cycle_q && ctl_led_cmd.abort |-> $past(led_run_q && stop_event));

  // a unit starts only after its last operation has ended, and never soon after an abort
  a_rx_start_ended :
  assert property (ctl_rx_cmd.start |-> !rx_open_q);
  a_tx_start_ended :
  assert property (ctl_tx_cmd.start |-> !tx_open_q);
  a_led_start_ended :
  assert property (ctl_led_cmd.start |-> !led_open_q);
  a_start_after_abort :
  assert property (any_start |-> !any_abort && since_abort_q >= SINCE_W'(RESTART_CYCLES));
  a_tx_start_after_end :
  assert property (ctl_tx_cmd.start |-> tx_since_end_q >= SINCE_W'(RESTART_CYCLES));
  a_led_start_after_end :
  assert property (ctl_led_cmd.start |-> led_since_end_q >= SINCE_W'(RESTART_CYCLES));

  c_rx_restart_shortest :
  cover property (ctl_rx_cmd.abort ##RESTART_CYCLES ctl_rx_cmd.start);

  // a timed receive never opens before its time
  a_rx_time :
  assert property (ctl_rx_cmd.start && $past(
      pend_when_q
  ) == WHEN_TIME |-> signed'(ctl_rx_cmd.time_at - ctl_unit_tb) < signed'(TB_W'(TB_STEP)));

  // listen excludes the other operations; transmit and receive overlap only in a turnaround
  a_listen_alone :
  assert property (!(led_run_q && (rx_run_q || tx_run_q)));
  a_start_idle :
  assert property (ctl_tx_cmd.start || ctl_led_cmd.start |-> $past(
      !rx_run_q && !tx_run_q && !led_run_q
  ));
  a_pend_alone :
  assert property (pend_q |-> !rx_run_q && !led_run_q);

  // receives are counted from their fire, and the held first-path figures carry the count of
  // the receive that took them
  logic [OPERATION_W-1:0] rx_operation;
  logic [OPERATION_W-1:0] first_path_operation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_operation         <= '0;
      first_path_operation <= '0;
    end else begin
      if (fire_rx) begin
        rx_operation <= rx_operation + 1'b1;
      end
      if (seq_res_fpd_take) begin
        first_path_operation <= rx_operation;
      end
    end
  end

  // nothing of an earlier operation is committed or signalled after its end
  a_first_path_current :
  assert property (seq_res_rx_commit |-> seq_res_fpd_take || first_path_operation == rx_operation);
  a_rx_groups_in_run :
  assert property (seq_res_rx_commit || seq_res_sts_commit || seq_res_pay_commit |-> rx_run_q);
  a_tx_group_in_run :
  assert property (seq_res_tx_commit |-> tx_run_q);
  a_led_group_in_run :
  assert property (seq_res_led_commit |-> led_run_q);
  a_completion_in_run :
  assert property ((seq_reg_status_set & COMPLETION_BITS) != '0
                   |-> rx_run_q || tx_run_q || led_run_q);
  a_rx_start_fired :
  assert property (ctl_rx_cmd.start |-> $past(fire_rx));
  a_tx_start_fired :
  assert property (ctl_tx_cmd.start |-> $past(fire_tx));
  a_led_start_fired :
  assert property (ctl_led_cmd.start |-> $past(fire_led));

  // timebase register and interrupt
  a_tb_register :
  assert property (seen_cycle_q |-> ctl_unit_tb == $past(tb_time));
  a_irq :
  assert property (irq == |(status_q & irq_en_q));

endmodule

bind itc_ctl itc_ctl_chk u_ctl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .tb_time           (tb_time),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .rf_rx_on          (rf_rx_on),
    .ctl_unit_tb       (ctl_unit_tb),
    .ctl_rx_cfg        (ctl_rx_cfg),
    .ctl_tx_cfg        (ctl_tx_cfg),
    .ctl_led_cfg       (ctl_led_cfg),
    .ctl_rx_cmd        (ctl_rx_cmd),
    .ctl_tx_cmd        (ctl_tx_cmd),
    .ctl_led_cmd       (ctl_led_cmd),
    .ctl_cir_rd        (ctl_cir_rd),
    .ctl_led_rd        (ctl_led_rd),
    .ctl_sts_key       (ctl_sts_key),
    .tx_ctl_buf        (tx_ctl_buf),
    .ctl_tx_buf        (ctl_tx_buf),
    .tx_ctl_status     (tx_ctl_status),
    .led_ctl_result    (led_ctl_result),
    .rx_bytes          (u_buf.rx_bytes_q),
    .mark_q            (u_key.mark_q),
    .key_clear         (u_key.key_clear),
    .status_q          (u_regs.status_q),
    .irq_en_q          (u_regs.irq_en_q),
    .rx_run_q          (u_seq.rx_run_q),
    .tx_run_q          (u_seq.tx_run_q),
    .led_run_q         (u_seq.led_run_q),
    .pend_q            (u_seq.pend_q),
    .pend_when_q       (u_seq.pend_when_q),
    .fire_rx           (u_seq.fire_rx),
    .fire_tx           (u_seq.fire_tx),
    .fire_led          (u_seq.fire_led),
    .seq_res_fpd_take  (seq_res_fpd_take),
    .seq_res_rx_commit (seq_res_rx_commit),
    .seq_res_sts_commit(seq_res_sts_commit),
    .seq_res_pay_commit(seq_res_pay_commit),
    .seq_res_tx_commit (seq_res_tx_commit),
    .seq_res_led_commit(seq_res_led_commit),
    .seq_reg_status_set(seq_reg_status_set)
);
