package itc_pkg;

  // sample grid and timebase
  localparam int unsigned LANES = 3;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned ADC_W = 6;
  localparam int unsigned TB_W = 40;
  localparam int unsigned TB_STEP = 192;
  localparam int unsigned UNITS_PER_NS = 64;
  localparam int unsigned UNIT_SHIFT = 6;

  // air format
  localparam int unsigned CHIP_NS = 8;
  localparam int unsigned CODE_LEN_MIN = 8;
  localparam int unsigned CODE_LEN_MAX = 127;
  localparam int unsigned CODE_LEN_W = 7;
  localparam int unsigned NPRE_MIN = 16;
  localparam int unsigned NPRE_W = 12;
  localparam int unsigned SFD_LEN_MIN = 4;
  localparam int unsigned SFD_LEN_MAX = 16;
  localparam int unsigned SFD_LEN_W = 5;
  localparam int unsigned SFD_RUN_MIN = 16;
  localparam int unsigned SFD_RUN_RATIO_LOG2 = 4;
  localparam int unsigned SFD_HEAD_SKIP = 4;
  localparam int unsigned SFD_HEAD_LEN = 16;
  localparam int unsigned SFD_HEAD_OTHERS = 1;
  localparam int unsigned STS_BLOCKS_MAX = 64;
  localparam int unsigned STS_BLOCKS_W = 7;
  localparam int unsigned STS_CHIPS_W = STS_BLOCKS_W + CODE_LEN_W;
  localparam int unsigned STS_CHIPS_MIN = 28;
  localparam int unsigned STS_FLOOR_STEPS = 14;
  localparam int unsigned PAY_BYTES_MAX = 127;
  localparam int unsigned PAY_BYTES_W = 7;
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned BURST_W = 5;

  // receive datapath widths
  localparam int unsigned RXS_W = 8;
  localparam int unsigned CORR_IN_W = 7;
  localparam int unsigned CORR_W = 14;
  localparam int unsigned MU_W = 16;
  localparam int unsigned MU_FRAC_W = 14;
  localparam int unsigned SYM_W = 16;
  localparam int unsigned GAIN_W = 5;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned NCO_TURN_W = 16;
  localparam int unsigned SAT_CNT_W = 16;

  // channel impulse response
  localparam int unsigned CIR_TAPS = 1024;
  localparam int unsigned TAP_W = 10;
  localparam int unsigned CIR_W = 24;
  localparam int unsigned CIR_TAPS_PER_WORD = 8;
  localparam int unsigned CIR_WORDS = 128;
  localparam int unsigned CIR_ADDR_W = 7;
  localparam int unsigned CIR_BANKS = 2;
  localparam int unsigned ACC_SYM_W = 11;
  localparam int unsigned TL_W = 24;
  localparam int unsigned CIR_RD_LATENCY = 2;

  // loops
  localparam int unsigned RATE_W = 32;

  // first path
  localparam int unsigned FRAC_W = 7;
  localparam int unsigned OFFSET_W = 11;
  localparam int unsigned MAG_W = 25;

  // sequence check and payload
  localparam int unsigned AES_W = 128;
  localparam int unsigned STS_TOL_W = 8;
  localparam int unsigned STS_PN_W = 16;
  localparam int unsigned PAY_SYM_W = 12;
  localparam int unsigned PAY_GAP_W = 20;
  localparam int unsigned CHAN_LEN_W = 6;
  localparam int unsigned CHAN_LEAD = 1;
  localparam int unsigned CHAN_TAPS = 63;
  localparam int unsigned DEM_POS_W = 24;
  localparam int unsigned DEM_TAP_W = 8;
  localparam int unsigned DEM_Z_W = 26;
  localparam int unsigned SOFT_W = 6;
  localparam int unsigned PAY_STEP_W = 11;

  // listen
  localparam int unsigned LED_TS_W = 10;
  localparam int unsigned LED_TSTEP_W = 5;
  localparam int unsigned LED_TW_W = 7;
  localparam int unsigned LED_PG_W = 6;
  localparam int unsigned LED_IDX_W = 10;
  localparam int unsigned LED_ADE_W = 6;
  localparam int unsigned LED_DELAY_W = 8;
  localparam int unsigned LED_PULSE_W = 5;

  // timeouts and delays
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned ANT_DELAY_W = 16;

  // transmit
  localparam int unsigned FINE_W = 6;
  localparam int unsigned TX_LEAD_CYCLES = 16;

  // register port
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [TB_W-1:0] tb_t;
  typedef logic signed [MU_W-1:0] mu_t;
  typedef logic [TAP_W-1:0] tap_t;
  typedef logic [SYM_W-1:0] sym_t;

  // ternary values: 2'b00 zero, 2'b01 plus one, 2'b11 minus one
  typedef logic [1:0] tern_t;
  localparam tern_t TERN_ZERO = 2'b00;
  localparam tern_t TERN_PLUS = 2'b01;
  localparam tern_t TERN_MINUS = 2'b11;

  typedef enum logic [1:0] {
    WHEN_NOW  = 2'd0,
    WHEN_TIME = 2'd1,
    WHEN_SYNC = 2'd2
  } when_e;

  // receive stream: ingest to tracking
  typedef struct packed {
    logic signed [RXS_W-1:0] i;
    logic signed [RXS_W-1:0] q;
  } rxs_smp_t;

  typedef struct packed {
    logic valid;
    logic hold;
    tb_t tag;
    logic [NCO_W-1:0] nco_phase;
    logic signed [NCO_TURN_W-1:0] nco_turns;
    logic [NCO_W-1:0] nco_freq;
    rxs_smp_t [LANES-1:0] smp;
  } rxin_stream_t;

  // receive stream: tracking to correlator, with framing labels
  typedef struct packed {
    logic signed [CORR_IN_W-1:0] i;
    logic signed [CORR_IN_W-1:0] q;
  } corr_smp_t;

  typedef struct packed {
    logic use_lag;
    logic sym_start;
    logic skip;
    corr_smp_t smp;
  } trk_lane_t;

  typedef struct packed {
    logic valid;
    logic hold;
    logic framed;
    logic seeded;
    tb_t tag;
    trk_lane_t [LANES-1:0] lane;
  } trk_stream_t;

  // one record per symbol, issued at its tap-p sample
  typedef struct packed {
    logic valid;
    sym_t sym;
    tb_t start_time;
    mu_t mu;
    logic signed [RATE_W-1:0] rate;
    logic [NCO_W-1:0] nco_phase;
    logic signed [NCO_TURN_W-1:0] nco_turns;
    logic [NCO_W-1:0] nco_freq;
  } trk_sym_t;

  // correlator output: one lag per lane
  typedef struct packed {
    logic signed [CORR_W-1:0] i;
    logic signed [CORR_W-1:0] q;
  } corr_t;

  // sts marks a lag correlated with a sequence block code, sts_first one of block 0
  typedef struct packed {
    logic use_lag;
    logic sym_start;
    logic sts;
    logic sts_first;
    tap_t tap;
    corr_t y;
    logic signed [TL_W-1:0] eps;
  } acq_lane_t;

  typedef struct packed {
    logic valid;
    logic hold;
    logic framed;
    logic seeded;
    tb_t tag;
    sym_t sym;
    acq_lane_t [LANES-1:0] lane;
  } acq_stream_t;

  // acquisition hand-off: time of the verified peak lag
  typedef struct packed {
    logic valid;
    tb_t peak_time;
  } acq_detect_t;

  // trigg-leach state returned by the cir engine
  typedef struct packed {
    tap_t tap;
    logic signed [TL_W-1:0] ef;
    logic [TL_W-1:0] ea;
  } tl_lane_t;

  typedef struct packed {
    logic valid;
    tb_t tag;
    sym_t sym;
    tl_lane_t [LANES-1:0] lane;
  } cir_tl_stream_t;

  // cir values and read ports
  typedef struct packed {
    logic signed [CIR_W-1:0] i;
    logic signed [CIR_W-1:0] q;
  } cir_val_t;

  typedef cir_val_t [CIR_TAPS_PER_WORD-1:0] cir_word_t;

  typedef struct packed {
    logic req;
    logic bank;
    logic [CIR_ADDR_W-1:0] addr;
  } cir_rd_req_t;

  typedef struct packed {
    logic valid;
    cir_word_t data;
  } cir_rd_rsp_t;

  typedef struct packed {
    logic req;
    logic bank;
    tap_t tap;
    logic imag;
  } cir_apb_req_t;

  typedef struct packed {
    logic valid;
    logic err;
    logic [APB_DATA_W-1:0] data;
  } cir_apb_rsp_t;

  // commands from control
  typedef struct packed {
    logic start;
    logic abort;
    when_e when;
    tb_t time_at;
  } cmd_t;

  // per-symbol ternary decision from sfd
  typedef struct packed {
    logic valid;
    sym_t sym;
    tern_t decision;
  } sfd_decision_t;

  // configuration, active copies loaded on start
  typedef struct packed {
    logic [CODE_LEN_W-1:0] len;
    logic [CODE_LEN_MAX-1:0] pos;
    logic [CODE_LEN_MAX-1:0] neg;
  } code_cfg_t;

  typedef struct packed {
    logic [SFD_LEN_W-1:0] len;
    logic [SFD_LEN_MAX-1:0] pos;
    logic [SFD_LEN_MAX-1:0] neg;
    logic [4:0] match_min;
  } sfd_cfg_t;

  typedef struct packed {
    logic agc_enable;
    logic [GAIN_W-1:0] gain_init;
    logic [3:0] window_log2;
    logic [15:0] power_high;
    logic [15:0] power_low;
    logic [3:0] dc_shift;
    logic [NCO_W-1:0] nco_freq;
  } rxin_cfg_t;

  typedef struct packed {
    logic [7:0] kappa;
    logic [3:0] rho_shift;
    logic [7:0] lambda;
    logic [7:0] warmup;
    logic [3:0] dwell;
    logic window_enable;
    logic [LED_TS_W-1:0] window_ns;
  } acq_cfg_t;

  typedef struct packed {
    logic [4:0] dll_prop_shift;
    logic [4:0] dll_rate_shift;
    logic [4:0] carrier_shift;
    logic [31:0] rate_ratio;
  } trk_cfg_t;

  typedef struct packed {
    logic [STS_BLOCKS_W-1:0] blocks;
    logic [STS_TOL_W-1:0] tolerance;
    logic [STS_PN_W-1:0] pn_floor;
  } sts_cfg_t;

  typedef struct packed {
    logic [PAY_SYM_W-1:0] sym_ns;
    logic [BURST_W-1:0] burst;
    logic [PAY_BYTES_W-1:0] bytes;
    logic [BURST_MAX-1:0] burst_code;
    logic [PAY_GAP_W-1:0] gap_ns;
  } pay_cfg_t;

  // active key and both starting counters
  typedef struct packed {
    logic [AES_W-1:0] key;
    logic [AES_W-1:0] tx_counter;
    logic [AES_W-1:0] rx_counter;
  } sts_key_t;

  typedef struct packed {
    logic [ACC_SYM_W-1:0] acc_symbols;
    logic [ACC_SYM_W-1:0] lock_symbols;
    tap_t peak_tap;
  } cir_cfg_t;

  typedef struct packed {
    logic [7:0] noise_mult;
    logic [7:0] peak_frac;
    tap_t sb_window;
    logic [3:0] noise_log2;
    logic [CHAN_LEN_W-1:0] chan_window;
  } fpd_cfg_t;

  typedef struct packed {
    code_cfg_t code;
    sfd_cfg_t sfd;
    rxin_cfg_t rxin;
    acq_cfg_t acq;
    cir_cfg_t cir;
    fpd_cfg_t fpd;
    trk_cfg_t trk;
    sts_cfg_t sts;
    pay_cfg_t pay;
    logic [TIMEOUT_W-1:0] pre_timeout;
    logic [TIMEOUT_W-1:0] sfd_timeout;
    logic [TIMEOUT_W-1:0] frame_timeout;
  } rx_cfg_t;

  typedef struct packed {
    code_cfg_t code;
    sfd_cfg_t sfd;
    sts_cfg_t sts;
    pay_cfg_t pay;
    logic [NPRE_W-1:0] npre;
    logic [ANT_DELAY_W-1:0] ant_delay;
  } tx_cfg_t;

  typedef struct packed {
    logic [LED_TS_W-1:0] ts_ns;
    logic [LED_TSTEP_W-1:0] tstep_ns;
    logic [LED_TW_W-1:0] tw_ns;
    logic [LED_PG_W-1:0] pg;
    logic [LED_DELAY_W-1:0] de_delay_ns;
    logic [LED_PULSE_W-1:0] dump_ns;
    logic [LED_PULSE_W-1:0] reset_ns;
    logic [LED_IDX_W-1:0] sb_window;
    logic handoff;
    logic [LED_IDX_W-1:0] last_index;
    logic [LED_TS_W-1:0] last_phase;
  } led_cfg_t;

  // results
  typedef struct packed {
    logic [GAIN_W-1:0] gain;
    logic [SAT_CNT_W-1:0] sat_count;
    logic adc_gap;
  } rxin_status_t;

  typedef struct packed {
    logic valid;
    tap_t peak_tap;
    logic [MAG_W-1:0] peak_mag;
    logic [MAG_W-1:0] noise;
    logic [MAG_W-1:0] threshold;
    tap_t fp_tap;
    logic signed [OFFSET_W-1:0] fp_offset;
    logic signed [FRAC_W-1:0] fp_frac;
    cir_val_t [2:0] fp_val;
  } fpd_result_t;

  // centre_* refer the averaged first-path phase to the centre of the accumulation
  typedef struct packed {
    logic valid;
    logic cir_short;
    tb_t timestamp;
    sym_t marker_sym;
    trk_sym_t marker;
    tb_t centre_time;
    logic [NCO_W-1:0] centre_phase;
    logic [NCO_W-1:0] centre_freq;
  } sfd_result_t;

  typedef struct packed {
    logic signed [RATE_W-1:0] clock_offset;
  } trk_result_t;

  typedef struct packed {
    logic valid;
    logic [NCO_W-1:0] freq;
  } trk_nco_t;

  typedef struct packed {
    logic acc_done;
    logic sts_done;
    logic lock;
    logic owned;
    logic [ACC_SYM_W-1:0] acc_count;
    sym_t last_sym;
    sym_t final_sym;
  } cir_status_t;

  typedef struct packed {
    logic req;
    logic [LED_IDX_W-1:0] index;
  } led_rd_req_t;

  typedef struct packed {
    logic valid;
    logic err;
    logic [LED_ADE_W-1:0] data;
  } led_rd_rsp_t;

  typedef struct packed {
    logic valid;
    logic late;
    logic [LED_IDX_W-1:0] found_index;
    logic [LED_IDX_W-1:0] max_index;
    logic [LED_ADE_W-1:0] max_value;
    tb_t sweep_start;
  } led_result_t;

  typedef struct packed {
    logic valid;
    tb_t phase_time;
    logic [LED_TS_W-1:0] period_ns;
  } led_phase_t;

  typedef struct packed {
    logic busy;
    logic done;
    logic late;
    logic ts_valid;
    tb_t timestamp;
    tb_t marker_time;
  } tx_status_t;

  // sequence block code, chip k is -1 where neg[k] is set and +1 otherwise
  typedef struct packed {
    logic valid;
    logic [STS_BLOCKS_W-1:0] block;
    logic [CODE_LEN_MAX-1:0] neg;
  } sts_code_t;

  typedef struct packed {
    logic valid;
    logic consistent;
    logic signed [OFFSET_W-1:0] fp_offset;
    logic [MAG_W-1:0] peak_mag;
    logic [MAG_W-1:0] noise;
  } sts_result_t;

  // channel window for the payload, one tap per cycle in window order
  typedef struct packed {
    logic valid;
    logic last;
    cir_val_t val;
  } fpd_chan_t;

  typedef struct packed {
    logic valid;
    logic [PAY_BYTES_W-1:0] index;
    logic [7:0] data;
  } dem_byte_t;

  typedef struct packed {
    logic valid;
    logic crc_ok;
    logic [PAY_BYTES_W-1:0] bytes;
  } dem_result_t;

  // payload receiver internals: window tap, half-symbol sums, soft pair
  typedef struct packed {
    logic signed [DEM_TAP_W-1:0] i;
    logic signed [DEM_TAP_W-1:0] q;
  } dem_tap_t;

  typedef struct packed {
    logic signed [DEM_Z_W-1:0] i;
    logic signed [DEM_Z_W-1:0] q;
  } dem_z_t;

  typedef struct packed {
    logic valid;
    dem_z_t [1:0] half;
  } dem_pair_t;

  typedef struct packed {
    logic valid;
    logic signed [SOFT_W-1:0] s133;
    logic signed [SOFT_W-1:0] s171;
  } dem_soft_t;

  typedef struct packed {
    logic req;
    logic [PAY_BYTES_W-1:0] index;
  } tx_buf_req_t;

  typedef struct packed {
    logic valid;
    logic [7:0] data;
  } tx_buf_rsp_t;

  // sequence peak fraction floor, 0xf0 from the least block chips of step 0 and 0x10 less at each later step
  localparam logic [STS_FLOOR_STEPS-1:0][STS_CHIPS_W-1:0] STS_FLOOR_CHIPS = {
    STS_CHIPS_W'(2136),
    STS_CHIPS_W'(949),
    STS_CHIPS_W'(532),
    STS_CHIPS_W'(339),
    STS_CHIPS_W'(235),
    STS_CHIPS_W'(172),
    STS_CHIPS_W'(130),
    STS_CHIPS_W'(102),
    STS_CHIPS_W'(82),
    STS_CHIPS_W'(66),
    STS_CHIPS_W'(53),
    STS_CHIPS_W'(46),
    STS_CHIPS_W'(38),
    STS_CHIPS_W'(STS_CHIPS_MIN)
  };

  function automatic logic [7:0] sts_fraction_floor(input logic [STS_CHIPS_W-1:0] chips);
    logic [7:0] floor;
    floor = '0;
    for (int step = 0; step < STS_FLOOR_STEPS; step++) begin
      if (chips >= STS_FLOOR_CHIPS[step]) begin
        floor = 8'(8'hf0 - 8'(16 * step));
      end
    end
    return floor;
  endfunction

endpackage
