package itc_ctl_pkg;

  import itc_pkg::*;

  localparam int unsigned FRAME_W = 16;
  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned BYTES_PER_WORD = APB_DATA_W / 8;
  localparam int unsigned TB_HI_W = TB_W - WORD_W;

  localparam logic [WORD_W-1:0] ID_VALUE = 32'h4954_4301;

  // control registers
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_EN = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_STATE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_START_TIME_LO = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_START_TIME_HI = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_TURN_DELAY = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_TB_LO = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_TB_HI = 16'h0024;

  // configuration words
  localparam int unsigned CFG_WORDS = 26;
  localparam logic [APB_ADDR_W-1:0] CFG_BASE = 16'h0100;
  localparam int unsigned CFG_CODE = 0;
  localparam int unsigned CFG_SFD_PATTERN = 1;
  localparam int unsigned CFG_SFD_MATCH = 2;
  localparam int unsigned CFG_RX_ACC = 3;
  localparam int unsigned CFG_RX_PEAK = 4;
  localparam int unsigned CFG_ACQ0 = 5;
  localparam int unsigned CFG_ACQ1 = 6;
  localparam int unsigned CFG_FPD0 = 7;
  localparam int unsigned CFG_FPD1 = 8;
  localparam int unsigned CFG_AGC = 9;
  localparam int unsigned CFG_AGC_POWER = 10;
  localparam int unsigned CFG_NCO_FREQ = 11;
  localparam int unsigned CFG_PRE_TIMEOUT = 12;
  localparam int unsigned CFG_SFD_TIMEOUT = 13;
  localparam int unsigned CFG_FRAME_TIMEOUT = 14;
  localparam int unsigned CFG_TX_ANT_DELAY = 15;
  localparam int unsigned CFG_STS = 16;
  localparam int unsigned CFG_PAY0 = 17;
  localparam int unsigned CFG_PAY1 = 18;
  localparam int unsigned CFG_LED0 = 20;
  localparam int unsigned CFG_LED1 = 21;
  localparam int unsigned CFG_LED2 = 22;
  localparam int unsigned CFG_TRK0 = 24;
  localparam int unsigned CFG_TRK1 = 25;

  // writable bits per configuration word, zero for the holes at 0x014C and 0x015C
  localparam logic [WORD_W-1:0] CFG_MASK[CFG_WORDS] = '{
      32'h1F0F_FF7F,
      32'hFFFF_FFFF,
      32'h0000_001F,
      32'h07FF_07FF,
      32'h0000_03FF,
      32'h00FF_0FFF,
      32'h83FF_0FFF,
      32'h3F0F_FFFF,
      32'h0000_03FF,
      32'h0F0F_1F01,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FF7F,
      32'h0FFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0000,
      32'h3F7F_7FFF,
      32'h801F_1FFF,
      32'h0000_03FF,
      32'h0000_0000,
      32'h001F_1F1F,
      32'hFFFF_FFFF
  };

  // result registers
  localparam logic [APB_ADDR_W-1:0] REG_RX_INFO = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] REG_RX_TS_LO = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] REG_RX_TS_HI = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] REG_FP_INDEX = 16'h020C;
  localparam logic [APB_ADDR_W-1:0] REG_FP_TAP = 16'h0210;
  localparam logic [APB_ADDR_W-1:0] REG_FP_VALUE = 16'h0214;
  localparam logic [APB_ADDR_W-1:0] REG_PEAK_MAG = 16'h022C;
  localparam logic [APB_ADDR_W-1:0] REG_NOISE = 16'h0230;
  localparam logic [APB_ADDR_W-1:0] REG_THRESHOLD = 16'h0234;
  localparam logic [APB_ADDR_W-1:0] REG_CLOCK_OFFSET = 16'h0238;
  localparam logic [APB_ADDR_W-1:0] REG_NCO_PHASE = 16'h023C;
  localparam logic [APB_ADDR_W-1:0] REG_NCO_FREQ_RX = 16'h0240;
  localparam logic [APB_ADDR_W-1:0] REG_RX_DIAG = 16'h0244;
  localparam logic [APB_ADDR_W-1:0] REG_RX_ACC_COUNT = 16'h0248;
  localparam logic [APB_ADDR_W-1:0] REG_STS_INFO = 16'h0250;
  localparam logic [APB_ADDR_W-1:0] REG_STS_FP = 16'h0254;
  localparam logic [APB_ADDR_W-1:0] REG_STS_PEAK = 16'h0258;
  localparam logic [APB_ADDR_W-1:0] REG_STS_NOISE = 16'h025C;
  localparam logic [APB_ADDR_W-1:0] REG_PAY_INFO = 16'h0260;
  localparam logic [APB_ADDR_W-1:0] REG_TX_INFO = 16'h0270;
  localparam logic [APB_ADDR_W-1:0] REG_TX_TS_LO = 16'h0274;
  localparam logic [APB_ADDR_W-1:0] REG_TX_TS_HI = 16'h0278;
  localparam logic [APB_ADDR_W-1:0] REG_LED_INFO = 16'h0280;
  localparam logic [APB_ADDR_W-1:0] REG_LED_RESULT = 16'h0284;
  localparam logic [APB_ADDR_W-1:0] REG_LED_START_LO = 16'h0288;
  localparam logic [APB_ADDR_W-1:0] REG_LED_START_HI = 16'h028C;
  localparam logic [APB_ADDR_W-1:0] REG_NCO_TIME_LO = 16'h0290;
  localparam logic [APB_ADDR_W-1:0] REG_NCO_TIME_HI = 16'h0294;

  // mapped result addresses
  function automatic logic result_mapped(input logic [APB_ADDR_W-1:0] addr);
    unique case (addr)
      REG_RX_INFO, REG_RX_TS_LO, REG_RX_TS_HI, REG_FP_INDEX, REG_FP_TAP,
      REG_FP_VALUE, REG_FP_VALUE + 16'd4, REG_FP_VALUE + 16'd8, REG_FP_VALUE + 16'd12,
      REG_FP_VALUE + 16'd16, REG_FP_VALUE + 16'd20, REG_PEAK_MAG, REG_NOISE, REG_THRESHOLD,
      REG_CLOCK_OFFSET, REG_NCO_PHASE, REG_NCO_FREQ_RX, REG_RX_DIAG, REG_RX_ACC_COUNT,
      REG_STS_INFO, REG_STS_FP, REG_STS_PEAK, REG_STS_NOISE, REG_PAY_INFO,
      REG_TX_INFO, REG_TX_TS_LO, REG_TX_TS_HI,
      REG_LED_INFO, REG_LED_RESULT, REG_LED_START_LO, REG_LED_START_HI,
      REG_NCO_TIME_LO, REG_NCO_TIME_HI:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // windows
  localparam logic [APB_ADDR_W-1:0] WIN_CODE = 16'h0400;
  localparam int unsigned CODE_WORDS = 8;
  localparam int unsigned CHIPS_PER_WORD = WORD_W / 2;
  localparam logic [APB_ADDR_W-1:0] WIN_KEY = 16'h0500;
  localparam int unsigned KEY_WORDS = 12;
  localparam int unsigned KEY_SECRET_WORDS = 4;
  localparam int unsigned COUNTER_WORDS = AES_W / WORD_W;
  localparam logic [APB_ADDR_W-1:0] WIN_TX_BUF = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] WIN_RX_BUF = 16'h0900;
  localparam int unsigned BUF_WORDS = 32;
  localparam int unsigned BUF_BYTES = BUF_WORDS * BYTES_PER_WORD;
  localparam logic [APB_ADDR_W-1:0] WIN_ADE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] WIN_CIR = 16'h4000;

  // status bits
  localparam int unsigned ST_RX_TS = 0;
  localparam int unsigned ST_RX_STS = 1;
  localparam int unsigned ST_RX_PAYLOAD = 2;
  localparam int unsigned ST_TX_DONE = 3;
  localparam int unsigned ST_LISTEN_DONE = 4;
  localparam int unsigned ST_OP_END = 5;
  localparam int unsigned ST_BUSY = 8;
  localparam int unsigned ST_STS_FAIL = 9;
  localparam int unsigned ST_CRC_FAIL = 10;
  localparam int unsigned ST_TS_INVALID = 11;
  localparam int unsigned ST_ADC_GAP = 16;
  localparam int unsigned ST_PRE_TIMEOUT = 17;
  localparam int unsigned ST_SFD_TIMEOUT = 18;
  localparam int unsigned ST_FRAME_TIMEOUT = 19;
  localparam int unsigned ST_CIR_SHORT = 20;
  localparam int unsigned ST_TX_LATE = 21;
  localparam int unsigned ST_TB_JUMP = 22;
  localparam int unsigned ST_CFG_ERR = 23;
  localparam int unsigned ST_ABORTED = 24;
  localparam int unsigned ST_LISTEN_LATE = 25;

  localparam logic [WORD_W-1:0] STATUS_MASK = 32'h03FF_0F3F;

  // first-path budget, 400 cycles
  localparam int unsigned FP_LATENCY_NS = 1200;

  // command register
  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_RX     = 3'd1,
    OP_TX     = 3'd2,
    OP_LISTEN = 3'd3,
    OP_ABORT  = 3'd4
  } op_e;

  typedef struct packed {
    logic  valid;
    op_e   op;
    when_e when;
    logic  turn;
  } ctl_cmd_t;

  // receive phase in STATE
  typedef enum logic [3:0] {
    PHASE_IDLE       = 4'd0,
    PHASE_SEARCH     = 4'd1,
    PHASE_SEED       = 4'd2,
    PHASE_ACCUMULATE = 4'd3,
    PHASE_FIRST_PATH = 4'd4,
    PHASE_SOF        = 4'd5,
    PHASE_DONE       = 4'd6,
    PHASE_GROUPS     = 4'd7
  } phase_e;

endpackage
