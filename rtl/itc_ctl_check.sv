module itc_ctl_check
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    // only the checked fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t  reg_chk_rx_cfg,
    input  tx_cfg_t  reg_chk_tx_cfg,
    input  led_cfg_t reg_chk_led_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     chk_seq_rx_ok,
    output logic     chk_seq_tx_ok,
    output logic     chk_seq_led_ok,
    output logic     chk_apb_code_current,

    output logic [LED_IDX_W-1:0] chk_seq_led_last_index,
    output logic [ LED_TS_W-1:0] chk_seq_led_last_phase
);

  localparam int unsigned LED_TS_MIN = 20;
  localparam int unsigned LED_TS_MAX = 1000;
  localparam int unsigned LED_TSTEP_MIN = 1;
  localparam int unsigned LED_TSTEP_MAX = 20;
  localparam int unsigned LED_TW_MIN = 4;
  localparam int unsigned LED_TW_MAX = 100;
  localparam int unsigned LED_PG_MIN = 1;
  localparam int unsigned LED_DE_DELAY_MIN = 5;
  localparam int unsigned LED_CAPTURE_NS = 3;
  localparam int unsigned GAP_W = LED_TS_W + 2;
  localparam int unsigned HALF_W = PAY_SYM_W + 1;
  localparam int unsigned SPACING_SYMBOLS = 3;
  localparam int unsigned SPACING_REACHES = 4;
  localparam int unsigned PULSE_REACH_NS = 8;
  localparam int unsigned SILENT_SYMBOLS = 2;
  localparam int unsigned SEQ_NS_W = PAY_GAP_W + 3;
  localparam int unsigned SPLIT = LED_TS_W / 2;
  localparam int unsigned STS_CODE_LEN_MIN = 16;
  localparam int unsigned CIR_CHIPS_MIN = 8;
  localparam int unsigned CHIP_GROUP = 16;
  localparam int unsigned CHIP_GROUPS = (CODE_LEN_MAX + CHIP_GROUP - 1) / CHIP_GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(CHIP_GROUP + 1);
  localparam int unsigned CHIP_COUNT_W = $clog2(CODE_LEN_MAX + 1);
  localparam int unsigned LOCK_MARGIN = 2;
  localparam int unsigned DLL_SHIFT_W = 5;
  localparam int unsigned DLL_NEED_W = DLL_SHIFT_W + 2;
  localparam int unsigned DLL_PROP_MIN = 2;
  localparam int unsigned DLL_RATE_MARGIN = 3;
  localparam int unsigned CHIP_SAMPLES_LOG2 = 3;

  logic                          rx_code_ok;
  logic                          rx_sfd_ok;
  logic                          rx_acc_ok;
  logic                          rx_lock_ok;
  logic                          rx_peak_ok;
  logic                          rx_pattern_ok;
  logic                          rx_sidelobe_ok;
  logic                          tx_code_ok;
  logic                          tx_sfd_ok;
  logic                          tx_npre_ok;
  logic                          led_range_ok;
  logic                          led_gap_ok;
  logic signed [      GAP_W-1:0] led_gap_low;
  logic signed [      GAP_W-1:0] led_gap_low_need;
  logic signed [      GAP_W-1:0] led_gap_high;
  logic signed [      GAP_W-1:0] led_gap_high_need;
  logic        [      TAP_W-1:0] rx_symbol_taps;
  logic                          rx_blocks_ok;
  logic        [STS_CHIPS_W-1:0] rx_block_chips;
  logic                          rx_pay_ok;
  logic                          tx_blocks_ok;
  logic                          tx_pay_ok;
  logic        [   SEQ_NS_W-1:0] rx_sequence_ns;
  logic        [   SEQ_NS_W-1:0] tx_sequence_ns;
  logic        [     HALF_W-1:0] rx_spacing_need;
  logic        [     HALF_W-1:0] tx_spacing_need;

  // listen position count
  logic        [   LED_TS_W-1:0] led_dividend;
  logic        [LED_TSTEP_W-1:0] led_divisor;
  logic        [   LED_TS_W-1:0] led_quotient;
  logic        [LED_TSTEP_W-1:0] led_remainder;
  logic        [   LED_TS_W-1:0] div_dividend_s1;
  logic        [LED_TSTEP_W-1:0] div_divisor_s1;
  logic        [   LED_TS_W-1:0] div_quotient_s1;
  logic        [LED_TSTEP_W-1:0] div_remainder_s1;
  logic        [   LED_TS_W-1:0] div_quotient_s2;
  logic        [LED_TSTEP_W-1:0] div_remainder_s2;

  // one restoring step; a remainder that is not below the divisor only comes from
  // a zero divisor, which the listen checks refuse
  function automatic logic [LED_TSTEP_W:0] divide_step(input logic [LED_TSTEP_W-1:0] remainder,
                                                       input logic dividend_bit,
                                                       input logic [LED_TSTEP_W-1:0] divisor);
    logic [LED_TSTEP_W:0] trial;
    trial = {remainder, dividend_bit};
    if (trial >= {1'b0, divisor}) begin
      return {1'b1, LED_TSTEP_W'(trial - {1'b0, divisor})};
    end
    return {1'b0, trial[LED_TSTEP_W-1:0]};
  endfunction

  // receive: chips beyond L arrive masked, so any set bit is a nonzero chip
  assign rx_code_ok = reg_chk_rx_cfg.code.len >= CODE_LEN_W'(CODE_LEN_MIN)
                   && |(reg_chk_rx_cfg.code.pos | reg_chk_rx_cfg.code.neg);
  assign rx_sfd_ok  = reg_chk_rx_cfg.sfd.len >= SFD_LEN_W'(SFD_LEN_MIN)
                   && reg_chk_rx_cfg.sfd.len <= SFD_LEN_W'(SFD_LEN_MAX);
  assign rx_acc_ok  = reg_chk_rx_cfg.cir.acc_symbols != '0
                   && reg_chk_rx_cfg.cir.acc_symbols <= ACC_SYM_W'(CIR_TAPS);

  // lock at most two symbols before the accumulation ends, so every gain step lands inside it
  assign rx_lock_ok = {1'b0, reg_chk_rx_cfg.cir.lock_symbols} + (ACC_SYM_W + 1)'(LOCK_MARGIN)
                   <= {1'b0, reg_chk_rx_cfg.cir.acc_symbols};

  // delay-lock loop gains
  logic [CODE_LEN_W-1:0] rx_code_less_one;
  logic [DLL_NEED_W-1:0] rx_symbol_log2;
  logic [DLL_NEED_W-1:0] rx_rate_need;
  logic                  rx_dll_on;
  logic                  rx_dll_ok;

  assign rx_code_less_one = reg_chk_rx_cfg.code.len - CODE_LEN_W'(1);

  // ceil(log2 N) is the bit length of L - 1 plus the three bits of 8 samples per chip
  always_comb begin
    rx_symbol_log2 = DLL_NEED_W'(CHIP_SAMPLES_LOG2);
    for (int k = 0; k < CODE_LEN_W; k++) begin
      if (rx_code_less_one[k]) begin
        rx_symbol_log2 = DLL_NEED_W'(CHIP_SAMPLES_LOG2 + k + 1);
      end
    end
  end

  assign rx_rate_need = DLL_NEED_W'({reg_chk_rx_cfg.trk.dll_prop_shift, 1'b0}) + rx_symbol_log2
                      + DLL_NEED_W'(DLL_RATE_MARGIN);
  assign rx_dll_on = reg_chk_rx_cfg.trk.dll_prop_shift != '0
                  || reg_chk_rx_cfg.trk.dll_rate_shift != '0;
  assign rx_dll_ok = !rx_dll_on
                  || (reg_chk_rx_cfg.trk.dll_prop_shift >= DLL_SHIFT_W'(DLL_PROP_MIN)
                      && (reg_chk_rx_cfg.trk.dll_rate_shift == '0
                          || DLL_NEED_W'(reg_chk_rx_cfg.trk.dll_rate_shift) >= rx_rate_need));

  assign rx_symbol_taps = TAP_W'(reg_chk_rx_cfg.code.len) * TAP_W'(CHIP_NS);
  assign rx_peak_ok = reg_chk_rx_cfg.cir.peak_tap < rx_symbol_taps;

  // pattern against silence and the preamble, two stages
  itc_ctl_pattern u_pattern (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_pat_sfd_cfg(reg_chk_rx_cfg.sfd),
      .pat_chk_ok     (rx_pattern_ok)
  );

  // pulse and code sidelobes against the peak fraction
  localparam int unsigned PEAK_FRAC_MIN = 'h30;

  logic rx_code_sidelobe_ok;
  logic rx_pulse_sidelobe_ok;

  // code sidelobes, one pass over the lags after every change
  itc_ctl_code_check u_code_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_code_rx_cfg (reg_chk_rx_cfg),
      .code_chk_ok     (rx_code_sidelobe_ok),
      .code_chk_current(chk_apb_code_current)
  );

  // the rounded leading sidelobe of the pulse reaches about a sixth of its peak
  assign rx_pulse_sidelobe_ok = reg_chk_rx_cfg.fpd.peak_frac >= 8'(PEAK_FRAC_MIN);
  assign rx_sidelobe_ok = rx_code_sidelobe_ok && rx_pulse_sidelobe_ok;

  // sequence blocks and payload layout
  // A payload that reaches every framing symbol can be made to pass for a preamble by its data.
  // Bursts at least three symbols and four burst reaches apart leave two of every twelve framing
  // symbols untouched, and two silent symbols after the sequence end a run begun in the pattern.
  assign rx_block_chips = STS_CHIPS_W'(reg_chk_rx_cfg.sts.blocks) * STS_CHIPS_W'(reg_chk_rx_cfg.code.len);
  assign rx_blocks_ok = reg_chk_rx_cfg.sts.blocks <= STS_BLOCKS_W'(STS_BLOCKS_MAX)
                     && (reg_chk_rx_cfg.sts.blocks == '0
                         || (reg_chk_rx_cfg.code.len >= CODE_LEN_W'(STS_CODE_LEN_MIN)
                             && rx_block_chips >= STS_CHIPS_W'(STS_CHIPS_MIN)));
  assign rx_sequence_ns = SEQ_NS_W'(reg_chk_rx_cfg.code.len) * SEQ_NS_W'(reg_chk_rx_cfg.sts.blocks)
                          * SEQ_NS_W'(CHIP_NS);
  assign rx_spacing_need = HALF_W'(SPACING_SYMBOLS * CHIP_NS) * HALF_W'(reg_chk_rx_cfg.code.len)
                         + HALF_W'(SPACING_REACHES * CHIP_NS) * HALF_W'(reg_chk_rx_cfg.pay.burst)
                         + HALF_W'(SPACING_REACHES * (2 * PULSE_REACH_NS - CHIP_NS));
  assign rx_pay_ok = reg_chk_rx_cfg.pay.sym_ns == '0
                  || (reg_chk_rx_cfg.pay.burst != '0
                      && reg_chk_rx_cfg.pay.burst <= BURST_W'(BURST_MAX)
                      && reg_chk_rx_cfg.fpd.chan_window != '0
                      && HALF_W'(reg_chk_rx_cfg.pay.sym_ns) >= rx_spacing_need
                      && SEQ_NS_W'(reg_chk_rx_cfg.pay.gap_ns)
                         >= rx_sequence_ns + SEQ_NS_W'(FP_LATENCY_NS)
                      && SEQ_NS_W'(reg_chk_rx_cfg.pay.gap_ns)
                         >= rx_sequence_ns + SEQ_NS_W'(SILENT_SYMBOLS * CHIP_NS)
                            * SEQ_NS_W'(reg_chk_rx_cfg.code.len) + SEQ_NS_W'(PULSE_REACH_NS));

  assign tx_blocks_ok = reg_chk_tx_cfg.sts.blocks <= STS_BLOCKS_W'(STS_BLOCKS_MAX);
  assign tx_sequence_ns = SEQ_NS_W'(reg_chk_tx_cfg.code.len) * SEQ_NS_W'(reg_chk_tx_cfg.sts.blocks)
                          * SEQ_NS_W'(CHIP_NS);
  assign tx_spacing_need = HALF_W'(SPACING_SYMBOLS * CHIP_NS) * HALF_W'(reg_chk_tx_cfg.code.len)
                         + HALF_W'(SPACING_REACHES * CHIP_NS) * HALF_W'(reg_chk_tx_cfg.pay.burst)
                         + HALF_W'(SPACING_REACHES * (2 * PULSE_REACH_NS - CHIP_NS));
  assign tx_pay_ok = reg_chk_tx_cfg.pay.sym_ns == '0
                  || (reg_chk_tx_cfg.pay.burst != '0
                      && reg_chk_tx_cfg.pay.burst <= BURST_W'(BURST_MAX)
                      && HALF_W'(reg_chk_tx_cfg.pay.sym_ns) >= tx_spacing_need
                      && SEQ_NS_W'(reg_chk_tx_cfg.pay.gap_ns)
                         >= tx_sequence_ns + SEQ_NS_W'(SILENT_SYMBOLS * CHIP_NS)
                            * SEQ_NS_W'(reg_chk_tx_cfg.code.len) + SEQ_NS_W'(PULSE_REACH_NS));

  // transmit
  assign tx_code_ok = reg_chk_tx_cfg.code.len >= CODE_LEN_W'(CODE_LEN_MIN)
                   && |(reg_chk_tx_cfg.code.pos | reg_chk_tx_cfg.code.neg);
  assign tx_sfd_ok  = reg_chk_tx_cfg.sfd.len >= SFD_LEN_W'(SFD_LEN_MIN)
                   && reg_chk_tx_cfg.sfd.len <= SFD_LEN_W'(SFD_LEN_MAX);
  assign tx_npre_ok = reg_chk_tx_cfg.npre >= NPRE_W'(NPRE_MIN);

  // listen ranges
  assign led_range_ok = reg_chk_led_cfg.ts_ns >= LED_TS_W'(LED_TS_MIN)
                     && reg_chk_led_cfg.ts_ns <= LED_TS_W'(LED_TS_MAX)
                     && reg_chk_led_cfg.tstep_ns >= LED_TSTEP_W'(LED_TSTEP_MIN)
                     && reg_chk_led_cfg.tstep_ns <= LED_TSTEP_W'(LED_TSTEP_MAX)
                     && LED_TS_W'(reg_chk_led_cfg.tstep_ns) < reg_chk_led_cfg.ts_ns
                     && reg_chk_led_cfg.tw_ns >= LED_TW_W'(LED_TW_MIN)
                     && reg_chk_led_cfg.tw_ns <= LED_TW_W'(LED_TW_MAX)
                     && reg_chk_led_cfg.pg >= LED_PG_W'(LED_PG_MIN)
                     && reg_chk_led_cfg.de_delay_ns >= LED_DELAY_W'(LED_DE_DELAY_MIN);

  // listen gaps: after int_minus on a downward pass, and after int_plus
  assign led_gap_low = signed'(GAP_W'(reg_chk_led_cfg.ts_ns))
                     - signed'(GAP_W'(reg_chk_led_cfg.tw_ns))
                     - signed'(GAP_W'({reg_chk_led_cfg.tstep_ns, 1'b0}));
  assign led_gap_low_need = signed'(GAP_W'(reg_chk_led_cfg.de_delay_ns))
                          + signed'(GAP_W'(reg_chk_led_cfg.reset_ns))
                          + signed'(GAP_W'(LED_CAPTURE_NS));
  assign led_gap_high = signed'(GAP_W'(reg_chk_led_cfg.ts_ns))
                      + signed'(GAP_W'(reg_chk_led_cfg.tstep_ns))
                      - signed'(GAP_W'(reg_chk_led_cfg.tw_ns));
  assign led_gap_high_need = signed'(GAP_W'(reg_chk_led_cfg.dump_ns));
  assign led_gap_ok = led_gap_low >= led_gap_low_need && led_gap_high >= led_gap_high_need;

  // nonzero chips, counted in groups and summed in the second stage
  logic [CHIP_GROUPS*CHIP_GROUP-1:0] rx_code_nonzero;
  logic [CHIP_GROUPS-1:0][GROUP_COUNT_W-1:0] rx_group_chips;
  logic [CHIP_GROUPS-1:0][GROUP_COUNT_W-1:0] rx_group_chips_s1;
  logic [CHIP_COUNT_W-1:0] rx_code_chips;
  logic [ACC_SYM_W-1:0] rx_acc_need;
  logic rx_cir_ok;

  assign rx_code_nonzero = (CHIP_GROUPS * CHIP_GROUP)'(reg_chk_rx_cfg.code.pos | reg_chk_rx_cfg.code.neg);

  always_comb begin
    rx_group_chips = '0;
    for (int g = 0; g < CHIP_GROUPS; g++) begin
      for (int k = 0; k < CHIP_GROUP; k++) begin
        rx_group_chips[g] = rx_group_chips[g] + GROUP_COUNT_W'(rx_code_nonzero[g*CHIP_GROUP+k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_group_chips_s1 <= '0;
    end else begin
      rx_group_chips_s1 <= rx_group_chips;
    end
  end

  always_comb begin
    rx_code_chips = '0;
    for (int g = 0; g < CHIP_GROUPS; g++) begin
      rx_code_chips = rx_code_chips + CHIP_COUNT_W'(rx_group_chips_s1[g]);
    end
  end

  // smallest RX_ACC for CIR_CHIPS_MIN accumulated chips
  // a count of 0 takes the default, because the code check refuses an all-zero code
  always_comb begin
    if (rx_code_chips >= CHIP_COUNT_W'(CIR_CHIPS_MIN)) begin
      rx_acc_need = ACC_SYM_W'(1);
    end else begin
      unique case (rx_code_chips[2:0])
        3'd1:    rx_acc_need = ACC_SYM_W'(8);
        3'd2:    rx_acc_need = ACC_SYM_W'(4);
        3'd3:    rx_acc_need = ACC_SYM_W'(3);
        default: rx_acc_need = ACC_SYM_W'(2);
      endcase
    end
  end

  assign rx_cir_ok = reg_chk_rx_cfg.cir.acc_symbols >= rx_acc_need;

  // registered, since a command is judged three cycles after the last staging write at the earliest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seq_rx_ok  <= 1'b0;
      chk_seq_tx_ok  <= 1'b0;
      chk_seq_led_ok <= 1'b0;
    end else begin
      chk_seq_rx_ok  <= rx_code_ok && rx_sfd_ok && rx_acc_ok && rx_peak_ok && rx_pattern_ok
                        && rx_blocks_ok && rx_pay_ok && rx_lock_ok && rx_cir_ok && rx_sidelobe_ok
                        && rx_dll_ok;
      chk_seq_tx_ok <= tx_code_ok && tx_sfd_ok && tx_npre_ok && tx_blocks_ok && tx_pay_ok;
      chk_seq_led_ok <= led_range_ok && led_gap_ok;
    end
  end

  // N - 1 = (Ts - 1) / tstep over two stages of five quotient bits
  assign led_dividend = reg_chk_led_cfg.ts_ns - LED_TS_W'(1);
  assign led_divisor  = reg_chk_led_cfg.tstep_ns;

  always_comb begin
    logic [LED_TSTEP_W:0] step;
    led_quotient  = '0;
    led_remainder = '0;
    for (int k = LED_TS_W - 1; k >= SPLIT; k--) begin
      step            = divide_step(led_remainder, led_dividend[k], led_divisor);
      led_quotient[k] = step[LED_TSTEP_W];
      led_remainder   = step[LED_TSTEP_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_dividend_s1  <= '0;
      div_divisor_s1   <= '0;
      div_quotient_s1  <= '0;
      div_remainder_s1 <= '0;
    end else begin
      div_dividend_s1  <= led_dividend;
      div_divisor_s1   <= led_divisor;
      div_quotient_s1  <= led_quotient;
      div_remainder_s1 <= led_remainder;
    end
  end

  always_comb begin
    logic [LED_TSTEP_W:0] step;
    div_quotient_s2  = div_quotient_s1;
    div_remainder_s2 = div_remainder_s1;
    for (int k = SPLIT - 1; k >= 0; k--) begin
      step               = divide_step(div_remainder_s2, div_dividend_s1[k], div_divisor_s1);
      div_quotient_s2[k] = step[LED_TSTEP_W];
      div_remainder_s2   = step[LED_TSTEP_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seq_led_last_index <= '0;
      chk_seq_led_last_phase <= '0;
    end else begin
      chk_seq_led_last_index <= div_quotient_s2;
      chk_seq_led_last_phase <= div_dividend_s1 - LED_TS_W'(div_remainder_s2);
    end
  end

endmodule
