module itc_ctl_check
  import itc_pkg::*;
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
    output logic     chk_seq_led_ok
);

  localparam int unsigned LED_TS_MIN = 20;
  localparam int unsigned LED_TS_MAX = 1000;
  localparam int unsigned LED_TSTEP_MIN = 1;
  localparam int unsigned LED_TSTEP_MAX = 20;
  localparam int unsigned LED_TW_MIN = 4;
  localparam int unsigned LED_TW_MAX = 100;
  localparam int unsigned LED_PG_MIN = 1;
  localparam int unsigned LED_CAPTURE_NS = 3;
  localparam int unsigned GAP_W = LED_TS_W + 2;

  logic                    rx_code_ok;
  logic                    rx_sfd_ok;
  logic                    rx_acc_ok;
  logic                    rx_peak_ok;
  logic                    tx_code_ok;
  logic                    tx_sfd_ok;
  logic                    tx_npre_ok;
  logic                    led_range_ok;
  logic                    led_gap_ok;
  logic signed [GAP_W-1:0] led_gap_low;
  logic signed [GAP_W-1:0] led_gap_low_need;
  logic signed [GAP_W-1:0] led_gap_high;
  logic signed [GAP_W-1:0] led_gap_high_need;
  logic        [TAP_W-1:0] rx_symbol_taps;

  // receive: chips beyond L arrive masked, so any set bit is a nonzero chip
  assign rx_code_ok = reg_chk_rx_cfg.code.len >= CODE_LEN_W'(CODE_LEN_MIN)
                   && |(reg_chk_rx_cfg.code.pos | reg_chk_rx_cfg.code.neg);
  assign rx_sfd_ok  = reg_chk_rx_cfg.sfd.len >= SFD_LEN_W'(SFD_LEN_MIN)
                   && reg_chk_rx_cfg.sfd.len <= SFD_LEN_W'(SFD_LEN_MAX);
  assign rx_acc_ok  = reg_chk_rx_cfg.cir.acc_symbols != '0
                   && reg_chk_rx_cfg.cir.acc_symbols <= ACC_SYM_W'(CIR_TAPS);

  assign rx_symbol_taps = TAP_W'(reg_chk_rx_cfg.code.len) * TAP_W'(CHIP_NS);
  assign rx_peak_ok = reg_chk_rx_cfg.cir.peak_tap < rx_symbol_taps;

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
                     && reg_chk_led_cfg.pg >= LED_PG_W'(LED_PG_MIN);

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

  // registered, since a command is judged three cycles after the last staging write at the earliest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seq_rx_ok  <= 1'b0;
      chk_seq_tx_ok  <= 1'b0;
      chk_seq_led_ok <= 1'b0;
    end else begin
      chk_seq_rx_ok  <= rx_code_ok && rx_sfd_ok && rx_acc_ok && rx_peak_ok;
      chk_seq_tx_ok  <= tx_code_ok && tx_sfd_ok && tx_npre_ok;
      chk_seq_led_ok <= led_range_ok && led_gap_ok;
    end
  end

endmodule
