module itc_ctl_regs
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         [    APB_ADDR_W-1:0] paddr,
    input  logic                              pprot_nonsecure,
    input  logic         [    APB_DATA_W-1:0] pwdata,
    input  logic         [BYTES_PER_WORD-1:0] pstrb,
    input  logic         [    APB_ADDR_W-1:0] apb_reg_addr,
    input  logic                              apb_reg_read,
    input  logic                              apb_reg_write,
    output logic         [    APB_DATA_W-1:0] reg_apb_rdata,
    output logic                              reg_apb_err,
    output cir_apb_req_t                      reg_apb_cir,
    output led_rd_req_t                       reg_apb_ade,

    input logic [APB_DATA_W-1:0] res_reg_rdata,

    output logic                         reg_key_write,
    output logic                         reg_buf_write,
    output logic [$clog2(KEY_WORDS)-1:0] reg_key_index,
    output logic [$clog2(BUF_WORDS)-1:0] reg_buf_index,
    output logic [           WORD_W-1:0] reg_wdata,
    output logic [           WORD_W-1:0] reg_wmask,
    input  logic [           WORD_W-1:0] buf_reg_tx_rdata,
    input  logic [           WORD_W-1:0] buf_reg_rx_rdata,

    input  tb_t                   ctl_unit_tb,
    input  logic     [WORD_W-1:0] seq_reg_state,
    input  logic     [WORD_W-1:0] seq_reg_status_set,
    output ctl_cmd_t              reg_seq_cmd,
    output tb_t                   reg_seq_start_time,
    output logic     [WORD_W-1:0] reg_seq_turn_delay,
    output rx_cfg_t               reg_stg_rx_cfg,
    output tx_cfg_t               reg_stg_tx_cfg,
    output led_cfg_t              reg_stg_led_cfg,
    output logic                  irq
);

  localparam int unsigned CTL_WORDS = 10;
  localparam int unsigned CFG_INDEX_W = 6;
  localparam int unsigned CFG_SEL_W = $clog2(CFG_WORDS);
  localparam int unsigned CODE_INDEX_W = $clog2(CODE_WORDS);
  localparam int unsigned KEY_INDEX_W = $clog2(KEY_WORDS);
  localparam int unsigned BUF_INDEX_W = $clog2(BUF_WORDS);
  localparam int unsigned CMD_OP_LSB = 0;
  localparam int unsigned CMD_WHEN_LSB = 4;
  localparam int unsigned CMD_TURN_BIT = 8;

  typedef struct packed {
    logic ctl;
    logic cfg;
    logic code;
    logic key;
    logic tx_buf;
    logic rx_buf;
    logic ade;
    logic cir;
    logic res;
  } hit_t;

  logic     [      WORD_W-1:0] status_q;
  logic     [      WORD_W-1:0] irq_en_q;
  logic     [      WORD_W-1:0] start_lo_q;
  logic     [     TB_HI_W-1:0] start_hi_q;
  logic     [      WORD_W-1:0] turn_delay_q;
  logic     [     TB_HI_W-1:0] tb_hi_q;
  logic     [      WORD_W-1:0] cfg_q        [ CFG_WORDS];
  logic     [      WORD_W-1:0] code_q       [CODE_WORDS];
  ctl_cmd_t                    cmd_q;

  logic     [      WORD_W-1:0] byte_mask;
  logic     [      WORD_W-1:0] wdata_masked;
  hit_t                        request_hit;
  // window hits matter on the request side only
  /* verilator lint_off UNUSEDSIGNAL */
  hit_t                        hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [  APB_ADDR_W-1:0] word_addr;
  logic     [             3:0] ctl_index;
  logic     [   CFG_SEL_W-1:0] cfg_index;
  logic     [CODE_INDEX_W-1:0] code_index;
  logic     [ KEY_INDEX_W-1:0] key_index;
  logic     [ BUF_INDEX_W-1:0] buf_index;
  logic     [      WORD_W-1:0] ctl_rdata;
  logic     [      WORD_W-1:0] rdata;
  logic     [      WORD_W-1:0] status_clear;
  logic                        cmd_write;
  op_e                         cmd_op;
  when_e                       cmd_when;
  logic                        cmd_known;
  logic     [CODE_LEN_MAX-1:0] code_pos;
  logic     [CODE_LEN_MAX-1:0] code_neg;

  // address decode, once for the request and once for the transfer in progress
  // the two low address bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hit_t decode(input logic [APB_ADDR_W-1:0] addr);
    /* verilator lint_on UNUSEDSIGNAL */
    hit_t                   result;
    logic [CFG_INDEX_W-1:0] index;

    index = addr[CFG_INDEX_W+1:2];
    result.ctl = addr[APB_ADDR_W-1:6] == '0 && addr[5:2] < 4'(CTL_WORDS);
    result.cfg    = addr[APB_ADDR_W-1:8] == CFG_BASE[APB_ADDR_W-1:8]
              && 32'(index) < CFG_WORDS
              && CFG_MASK[index[CFG_SEL_W-1:0]] != '0;
    result.code = addr[APB_ADDR_W-1:CODE_INDEX_W+2] == WIN_CODE[APB_ADDR_W-1:CODE_INDEX_W+2];
    result.key = addr[APB_ADDR_W-1:8] == WIN_KEY[APB_ADDR_W-1:8] && addr[7:2] < 6'(KEY_WORDS);
    result.tx_buf = addr[APB_ADDR_W-1:BUF_INDEX_W+2] == WIN_TX_BUF[APB_ADDR_W-1:BUF_INDEX_W+2];
    result.rx_buf = addr[APB_ADDR_W-1:BUF_INDEX_W+2] == WIN_RX_BUF[APB_ADDR_W-1:BUF_INDEX_W+2];
    result.ade = addr[APB_ADDR_W-1:LED_IDX_W+2] == WIN_ADE[APB_ADDR_W-1:LED_IDX_W+2];
    result.cir = addr[APB_ADDR_W-1:TAP_W+4] == WIN_CIR[APB_ADDR_W-1:TAP_W+4];
    result.res = result_mapped({addr[APB_ADDR_W-1:2], 2'b00});
    return result;
  endfunction

  assign request_hit       = decode(paddr);
  assign hit               = decode(apb_reg_addr);

  // the key window takes secure accesses only
  assign reg_apb_err       = request_hit == '0 || (request_hit.key && pprot_nonsecure);

  assign reg_apb_cir.req   = request_hit.cir;
  assign reg_apb_cir.bank  = paddr[TAP_W+3];
  assign reg_apb_cir.tap   = paddr[TAP_W+2:3];
  assign reg_apb_cir.imag  = paddr[2];

  assign reg_apb_ade.req   = request_hit.ade;
  assign reg_apb_ade.index = paddr[LED_IDX_W+1:2];

  assign word_addr         = {apb_reg_addr[APB_ADDR_W-1:2], 2'b00};
  assign ctl_index         = apb_reg_addr[5:2];
  assign cfg_index         = apb_reg_addr[CFG_SEL_W+1:2];
  assign code_index        = apb_reg_addr[CODE_INDEX_W+1:2];
  assign key_index         = apb_reg_addr[KEY_INDEX_W+1:2];
  assign buf_index         = apb_reg_addr[BUF_INDEX_W+1:2];

  // read data
  always_comb begin
    ctl_rdata = '0;
    unique case (word_addr)
      REG_ID:            ctl_rdata = ID_VALUE;
      REG_STATUS:        ctl_rdata = status_q;
      REG_IRQ_EN:        ctl_rdata = irq_en_q;
      REG_STATE:         ctl_rdata = seq_reg_state;
      REG_START_TIME_LO: ctl_rdata = start_lo_q;
      REG_START_TIME_HI: ctl_rdata = WORD_W'(start_hi_q);
      REG_TURN_DELAY:    ctl_rdata = turn_delay_q;
      REG_TB_LO:         ctl_rdata = ctl_unit_tb[WORD_W-1:0];
      REG_TB_HI:         ctl_rdata = WORD_W'(tb_hi_q);
      default:           ctl_rdata = '0;
    endcase
  end

  always_comb begin
    rdata = '0;
    if (hit.ctl) begin
      rdata = ctl_rdata;
    end else if (hit.cfg) begin
      rdata = cfg_q[cfg_index];
    end else if (hit.code) begin
      rdata = code_q[code_index];
    end else if (hit.tx_buf) begin
      rdata = buf_reg_tx_rdata;
    end else if (hit.rx_buf) begin
      rdata = buf_reg_rx_rdata;
    end else if (hit.res) begin
      rdata = res_reg_rdata;
    end
  end

  assign reg_apb_rdata = rdata;

  // write data
  for (genvar b = 0; b < BYTES_PER_WORD; b++) begin : g_byte_mask
    assign byte_mask[b*8+:8] = {8{pstrb[b]}};
  end

  assign wdata_masked = pwdata & byte_mask;

  assign status_clear = (apb_reg_write && hit.ctl && ctl_index == REG_STATUS[5:2])
                      ? wdata_masked & STATUS_MASK : '0;

  // a hardware set in the same cycle as a clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (status_clear != '0 || seq_reg_status_set != '0) begin
      status_q <= (status_q & ~status_clear) | (seq_reg_status_set & STATUS_MASK);
    end
  end

  assign irq = |(status_q & irq_en_q);

  // control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q     <= '0;
      start_lo_q   <= '0;
      start_hi_q   <= '0;
      turn_delay_q <= '0;
    end else if (apb_reg_write && hit.ctl) begin
      unique case (ctl_index)
        REG_IRQ_EN[5:2]: begin
          irq_en_q <= (irq_en_q & ~(byte_mask & STATUS_MASK)) | (wdata_masked & STATUS_MASK);
        end
        REG_START_TIME_LO[5:2]: begin
          start_lo_q <= (start_lo_q & ~byte_mask) | wdata_masked;
        end
        REG_START_TIME_HI[5:2]: begin
          start_hi_q <= (start_hi_q & ~byte_mask[TB_HI_W-1:0]) | wdata_masked[TB_HI_W-1:0];
        end
        REG_TURN_DELAY[5:2]: begin
          turn_delay_q <= (turn_delay_q & ~byte_mask) | wdata_masked;
        end
        default: begin
        end
      endcase
    end
  end

  // high timebase word captured by a read of the low word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_hi_q <= '0;
    end else if (apb_reg_read && hit.ctl && ctl_index == REG_TB_LO[5:2]) begin
      tb_hi_q <= ctl_unit_tb[TB_W-1:WORD_W];
    end
  end

  // command, registered so that the sequencer sees it one cycle after the access
  assign cmd_write = apb_reg_write && hit.ctl && ctl_index == REG_CMD[5:2];
  assign cmd_op = op_e'(wdata_masked[CMD_OP_LSB+:3]);
  assign cmd_when = when_e'(wdata_masked[CMD_WHEN_LSB+:2]);
  assign cmd_known = (cmd_op == OP_ABORT || cmd_op == OP_RX || cmd_op == OP_TX
                      || cmd_op == OP_LISTEN)
                  && cmd_when != 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (cmd_write || cmd_q.valid) begin
      cmd_q.valid <= cmd_write && cmd_known;
      cmd_q.op    <= cmd_op;
      cmd_q.when  <= cmd_when;
      cmd_q.turn  <= wdata_masked[CMD_TURN_BIT];
    end
  end

  assign reg_seq_cmd        = cmd_q;
  assign reg_seq_start_time = {start_hi_q, start_lo_q};
  assign reg_seq_turn_delay = turn_delay_q;

  // staging configuration and windows
  for (genvar w = 0; w < CFG_WORDS; w++) begin : g_cfg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[w] <= '0;
      end else if (apb_reg_write && hit.cfg && 32'(cfg_index) == w) begin
        cfg_q[w] <= (cfg_q[w] & ~(byte_mask & CFG_MASK[w])) | (wdata_masked & CFG_MASK[w]);
      end
    end
  end

  for (genvar w = 0; w < CODE_WORDS; w++) begin : g_code
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_q[w] <= '0;
      end else if (apb_reg_write && hit.code && 32'(code_index) == w) begin
        code_q[w] <= (code_q[w] & ~byte_mask) | wdata_masked;
      end
    end
  end

  // key and buffer windows live in their own modules
  assign reg_key_write = apb_reg_write && hit.key;
  assign reg_buf_write = apb_reg_write && hit.tx_buf;
  assign reg_key_index = key_index;
  assign reg_buf_index = buf_index;
  assign reg_wdata     = wdata_masked;
  assign reg_wmask     = byte_mask;

  // code chips beyond L are passed as zero
  for (genvar k = 0; k < CODE_LEN_MAX; k++) begin : g_chip
    logic [1:0] chip;
    logic       in_code;

    assign chip        = code_q[k/CHIPS_PER_WORD][2*(k%CHIPS_PER_WORD)+:2];
    assign in_code     = CODE_LEN_W'(k) < cfg_q[CFG_CODE][CODE_LEN_W-1:0];
    assign code_pos[k] = in_code && chip == TERN_PLUS;
    assign code_neg[k] = in_code && chip == TERN_MINUS;
  end

  // staging copies as seen by the units
  always_comb begin
    reg_stg_rx_cfg                    = '0;

    reg_stg_rx_cfg.code.len           = cfg_q[CFG_CODE][6:0];
    reg_stg_rx_cfg.code.pos           = code_pos;
    reg_stg_rx_cfg.code.neg           = code_neg;

    reg_stg_rx_cfg.sfd.len            = cfg_q[CFG_CODE][28:24];
    reg_stg_rx_cfg.sfd.pos            = cfg_q[CFG_SFD_PATTERN][15:0];
    reg_stg_rx_cfg.sfd.neg            = cfg_q[CFG_SFD_PATTERN][31:16];
    reg_stg_rx_cfg.sfd.match_min      = cfg_q[CFG_SFD_MATCH][4:0];

    reg_stg_rx_cfg.rxin.agc_enable    = cfg_q[CFG_AGC][0];
    reg_stg_rx_cfg.rxin.gain_init     = cfg_q[CFG_AGC][12:8];
    reg_stg_rx_cfg.rxin.window_log2   = cfg_q[CFG_AGC][19:16];
    reg_stg_rx_cfg.rxin.dc_shift      = cfg_q[CFG_AGC][27:24];
    reg_stg_rx_cfg.rxin.power_high    = cfg_q[CFG_AGC_POWER][15:0];
    reg_stg_rx_cfg.rxin.power_low     = cfg_q[CFG_AGC_POWER][31:16];
    reg_stg_rx_cfg.rxin.nco_freq      = cfg_q[CFG_NCO_FREQ];

    reg_stg_rx_cfg.acq.kappa          = cfg_q[CFG_ACQ0][7:0];
    reg_stg_rx_cfg.acq.rho_shift      = cfg_q[CFG_ACQ0][11:8];
    reg_stg_rx_cfg.acq.lambda         = cfg_q[CFG_ACQ0][23:16];
    reg_stg_rx_cfg.acq.warmup         = cfg_q[CFG_ACQ1][7:0];
    reg_stg_rx_cfg.acq.dwell          = cfg_q[CFG_ACQ1][11:8];
    reg_stg_rx_cfg.acq.window_ns      = cfg_q[CFG_ACQ1][25:16];
    reg_stg_rx_cfg.acq.window_enable  = cfg_q[CFG_ACQ1][31];

    reg_stg_rx_cfg.cir.acc_symbols    = cfg_q[CFG_RX_ACC][10:0];
    reg_stg_rx_cfg.cir.lock_symbols   = cfg_q[CFG_RX_ACC][26:16];
    reg_stg_rx_cfg.cir.peak_tap       = cfg_q[CFG_RX_PEAK][9:0];

    reg_stg_rx_cfg.fpd.noise_mult     = cfg_q[CFG_FPD0][7:0];
    reg_stg_rx_cfg.fpd.peak_frac      = cfg_q[CFG_FPD0][15:8];
    reg_stg_rx_cfg.fpd.noise_log2     = cfg_q[CFG_FPD0][19:16];
    reg_stg_rx_cfg.fpd.chan_window    = cfg_q[CFG_FPD0][29:24];
    reg_stg_rx_cfg.fpd.sb_window      = cfg_q[CFG_FPD1][9:0];

    reg_stg_rx_cfg.trk.dll_prop_shift = cfg_q[CFG_TRK0][4:0];
    reg_stg_rx_cfg.trk.dll_rate_shift = cfg_q[CFG_TRK0][12:8];
    reg_stg_rx_cfg.trk.carrier_shift  = cfg_q[CFG_TRK0][20:16];
    reg_stg_rx_cfg.trk.rate_ratio     = cfg_q[CFG_TRK1];

    reg_stg_rx_cfg.sts.blocks         = cfg_q[CFG_STS][6:0];
    reg_stg_rx_cfg.sts.tolerance      = cfg_q[CFG_STS][15:8];
    reg_stg_rx_cfg.sts.pn_floor       = cfg_q[CFG_STS][31:16];

    reg_stg_rx_cfg.pay.sym_ns         = cfg_q[CFG_PAY0][11:0];
    reg_stg_rx_cfg.pay.burst          = cfg_q[CFG_PAY0][16:12];
    reg_stg_rx_cfg.pay.bytes          = cfg_q[CFG_PAY0][23:17];
    reg_stg_rx_cfg.pay.burst_code     = cfg_q[CFG_PAY1][15:0];
    reg_stg_rx_cfg.pay.gap_ns         = {cfg_q[CFG_PAY0][27:24], cfg_q[CFG_PAY1][31:16]};

    reg_stg_rx_cfg.pre_timeout        = cfg_q[CFG_PRE_TIMEOUT][TIMEOUT_W-1:0];
    reg_stg_rx_cfg.sfd_timeout        = cfg_q[CFG_SFD_TIMEOUT][TIMEOUT_W-1:0];
    reg_stg_rx_cfg.frame_timeout      = cfg_q[CFG_FRAME_TIMEOUT][TIMEOUT_W-1:0];
  end

  always_comb begin
    reg_stg_tx_cfg           = '0;
    reg_stg_tx_cfg.code      = reg_stg_rx_cfg.code;
    reg_stg_tx_cfg.sfd       = reg_stg_rx_cfg.sfd;
    reg_stg_tx_cfg.sts       = reg_stg_rx_cfg.sts;
    reg_stg_tx_cfg.pay       = reg_stg_rx_cfg.pay;
    reg_stg_tx_cfg.npre      = cfg_q[CFG_CODE][19:8];
    reg_stg_tx_cfg.ant_delay = cfg_q[CFG_TX_ANT_DELAY][ANT_DELAY_W-1:0];
  end

  always_comb begin
    reg_stg_led_cfg             = '0;
    reg_stg_led_cfg.ts_ns       = cfg_q[CFG_LED0][9:0];
    reg_stg_led_cfg.tstep_ns    = cfg_q[CFG_LED0][14:10];
    reg_stg_led_cfg.tw_ns       = cfg_q[CFG_LED0][22:16];
    reg_stg_led_cfg.pg          = cfg_q[CFG_LED0][29:24];
    reg_stg_led_cfg.de_delay_ns = cfg_q[CFG_LED1][7:0];
    reg_stg_led_cfg.dump_ns     = cfg_q[CFG_LED1][12:8];
    reg_stg_led_cfg.reset_ns    = cfg_q[CFG_LED1][20:16];
    reg_stg_led_cfg.handoff     = cfg_q[CFG_LED1][31];
    reg_stg_led_cfg.sb_window   = cfg_q[CFG_LED2][9:0];
  end

endmodule
