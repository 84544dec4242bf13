module itc_ctl_res
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the two low address bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] apb_reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  apb_reg_read,
    output logic [APB_DATA_W-1:0] res_reg_rdata,

    input logic               seq_res_fpd_take,
    input logic               seq_res_rx_commit,
    input logic [FRAME_W-1:0] seq_res_rx_frame,
    input logic               seq_res_rx_invalid,
    input logic               seq_res_sts_commit,
    input logic               seq_res_pay_commit,
    input logic               seq_res_tx_commit,
    input logic [FRAME_W-1:0] seq_res_tx_frame,
    input logic               seq_res_led_commit,
    input logic [FRAME_W-1:0] seq_res_led_frame,

    // valid flags of the two results are taken by the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input fpd_result_t                 fpd_ctl_result,
    input tb_t                         sfd_ctl_timestamp,
    input tb_t                         sfd_ctl_centre_time,
    input logic        [    NCO_W-1:0] sfd_ctl_centre_phase,
    input logic        [    NCO_W-1:0] sfd_ctl_centre_freq,
    input trk_result_t                 trk_ctl_result,
    input logic        [   GAIN_W-1:0] rxin_ctl_gain,
    input logic        [SAT_CNT_W-1:0] rxin_ctl_sat_count,
    input logic        [ACC_SYM_W-1:0] cir_ctl_acc_count,
    input tb_t                         tx_ctl_timestamp,
    input led_result_t                 led_ctl_result,
    input sts_result_t                 sts_ctl_result,
    input dem_result_t                 dem_ctl_result
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    tap_t                       peak_tap;
    logic [MAG_W-1:0]           peak_mag;
    logic [MAG_W-1:0]           noise;
    logic [MAG_W-1:0]           threshold;
    tap_t                       fp_tap;
    logic signed [OFFSET_W-1:0] fp_offset;
    logic signed [FRAC_W-1:0]   fp_frac;
    cir_val_t [2:0]             fp_val;
  } fpd_group_t;

  typedef struct packed {
    logic [FRAME_W-1:0]   frame;
    logic                 valid;
    logic                 invalid;
    tb_t                  timestamp;
    fpd_group_t           fpd;
    logic signed [31:0]   clock_offset;
    logic [NCO_W-1:0]     nco_phase;
    logic [NCO_W-1:0]     nco_freq;
    tb_t                  nco_time;
    logic [GAIN_W-1:0]    gain;
    logic [SAT_CNT_W-1:0] sat_count;
    logic [ACC_SYM_W-1:0] acc_count;
  } rx_group_t;

  typedef struct packed {
    logic [FRAME_W-1:0]         frame;
    logic                       valid;
    logic                       consistent;
    logic signed [OFFSET_W-1:0] fp_offset;
    logic [MAG_W-1:0]           peak_mag;
    logic [MAG_W-1:0]           noise;
  } sts_group_t;

  typedef struct packed {
    logic [FRAME_W-1:0]     frame;
    logic                   valid;
    logic                   crc_ok;
    logic [PAY_BYTES_W-1:0] bytes;
  } pay_group_t;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic               valid;
    tb_t                timestamp;
  } tx_group_t;

  typedef struct packed {
    logic [FRAME_W-1:0]   frame;
    logic                 valid;
    logic [LED_IDX_W-1:0] found_index;
    logic [LED_IDX_W-1:0] max_index;
    logic [LED_ADE_W-1:0] max_value;
    tb_t                  sweep_start;
  } led_group_t;

  localparam int unsigned INFO_VALID_BIT = 16;
  localparam int unsigned INFO_INVALID_BIT = 17;
  localparam int unsigned INFO_FLAG_BIT = 17;
  localparam int unsigned INFO_BYTES_LSB = 24;
  localparam int unsigned FP_VALUE_WORDS = 6;

  fpd_group_t                  fpd_pending_q;
  fpd_group_t                  fpd_live;
  rx_group_t                   rx_q;
  sts_group_t                  sts_q;
  pay_group_t                  pay_q;
  tx_group_t                   tx_q;
  led_group_t                  led_q;
  logic       [   TB_HI_W-1:0] rx_ts_hi_q;
  logic       [   TB_HI_W-1:0] tx_ts_hi_q;
  logic       [   TB_HI_W-1:0] led_start_hi_q;
  logic       [   TB_HI_W-1:0] nco_time_hi_q;
  logic       [APB_ADDR_W-1:0] word_addr;
  logic       [APB_DATA_W-1:0] fp_value_word  [FP_VALUE_WORDS];

  assign fpd_live.peak_tap  = fpd_ctl_result.peak_tap;
  assign fpd_live.peak_mag  = fpd_ctl_result.peak_mag;
  assign fpd_live.noise     = fpd_ctl_result.noise;
  assign fpd_live.threshold = fpd_ctl_result.threshold;
  assign fpd_live.fp_tap    = fpd_ctl_result.fp_tap;
  assign fpd_live.fp_offset = fpd_ctl_result.fp_offset;
  assign fpd_live.fp_frac   = fpd_ctl_result.fp_frac;
  assign fpd_live.fp_val    = fpd_ctl_result.fp_val;

  // first-path figures wait here for the timestamp so that the group commits whole
  always_ff @(posedge clk) begin
    if (seq_res_fpd_take) begin
      fpd_pending_q <= fpd_live;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_q <= '0;
    end else if (seq_res_rx_commit) begin
      rx_q.frame        <= seq_res_rx_frame;
      rx_q.valid        <= 1'b1;
      rx_q.invalid      <= seq_res_rx_invalid;
      rx_q.timestamp    <= sfd_ctl_timestamp;
      rx_q.fpd          <= seq_res_fpd_take ? fpd_live : fpd_pending_q;
      rx_q.clock_offset <= trk_ctl_result.clock_offset;
      rx_q.nco_phase    <= sfd_ctl_centre_phase;
      rx_q.nco_freq     <= sfd_ctl_centre_freq;
      rx_q.nco_time     <= sfd_ctl_centre_time;
      rx_q.gain         <= rxin_ctl_gain;
      rx_q.sat_count    <= rxin_ctl_sat_count;
      rx_q.acc_count    <= cir_ctl_acc_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_q <= '0;
    end else if (seq_res_sts_commit) begin
      sts_q.frame      <= seq_res_rx_frame;
      sts_q.valid      <= 1'b1;
      sts_q.consistent <= sts_ctl_result.consistent;
      sts_q.fp_offset  <= sts_ctl_result.fp_offset;
      sts_q.peak_mag   <= sts_ctl_result.peak_mag;
      sts_q.noise      <= sts_ctl_result.noise;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_q <= '0;
    end else if (seq_res_pay_commit) begin
      pay_q.frame  <= seq_res_rx_frame;
      pay_q.valid  <= 1'b1;
      pay_q.crc_ok <= dem_ctl_result.crc_ok;
      pay_q.bytes  <= dem_ctl_result.bytes;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_q <= '0;
    end else if (seq_res_tx_commit) begin
      tx_q.frame     <= seq_res_tx_frame;
      tx_q.valid     <= 1'b1;
      tx_q.timestamp <= tx_ctl_timestamp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_q <= '0;
    end else if (seq_res_led_commit) begin
      led_q.frame       <= seq_res_led_frame;
      led_q.valid       <= 1'b1;
      led_q.found_index <= led_ctl_result.found_index;
      led_q.max_index   <= led_ctl_result.max_index;
      led_q.max_value   <= led_ctl_result.max_value;
      led_q.sweep_start <= led_ctl_result.sweep_start;
    end
  end

  // high words captured by reads of the low words
  assign word_addr = {apb_reg_addr[APB_ADDR_W-1:2], 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ts_hi_q     <= '0;
      tx_ts_hi_q     <= '0;
      led_start_hi_q <= '0;
      nco_time_hi_q  <= '0;
    end else if (apb_reg_read) begin
      if (word_addr == REG_RX_TS_LO) begin
        rx_ts_hi_q <= rx_q.timestamp[TB_W-1:WORD_W];
      end
      if (word_addr == REG_TX_TS_LO) begin
        tx_ts_hi_q <= tx_q.timestamp[TB_W-1:WORD_W];
      end
      if (word_addr == REG_LED_START_LO) begin
        led_start_hi_q <= led_q.sweep_start[TB_W-1:WORD_W];
      end
      if (word_addr == REG_NCO_TIME_LO) begin
        nco_time_hi_q <= rx_q.nco_time[TB_W-1:WORD_W];
      end
    end
  end

  // taps before, at and after the first path, I then Q, sign-extended
  for (genvar v = 0; v < 3; v++) begin : g_fp_value
    assign fp_value_word[2*v]   = WORD_W'(signed'(rx_q.fpd.fp_val[v].i));
    assign fp_value_word[2*v+1] = WORD_W'(signed'(rx_q.fpd.fp_val[v].q));
  end

  always_comb begin
    res_reg_rdata = '0;
    unique case (word_addr)
      REG_RX_INFO: begin
        res_reg_rdata[FRAME_W-1:0]      = rx_q.frame;
        res_reg_rdata[INFO_VALID_BIT]   = rx_q.valid;
        res_reg_rdata[INFO_INVALID_BIT] = rx_q.invalid;
      end
      REG_RX_TS_LO:      res_reg_rdata = rx_q.timestamp[WORD_W-1:0];
      REG_RX_TS_HI:      res_reg_rdata = WORD_W'(rx_ts_hi_q);
      REG_FP_INDEX: begin
        res_reg_rdata[OFFSET_W-1:0] = rx_q.fpd.fp_offset;
        res_reg_rdata[16+:FRAC_W]   = rx_q.fpd.fp_frac;
      end
      REG_FP_TAP: begin
        res_reg_rdata[TAP_W-1:0] = rx_q.fpd.fp_tap;
        res_reg_rdata[16+:TAP_W] = rx_q.fpd.peak_tap;
      end
      REG_FP_VALUE:      res_reg_rdata = fp_value_word[0];
      REG_FP_VALUE + 4:  res_reg_rdata = fp_value_word[1];
      REG_FP_VALUE + 8:  res_reg_rdata = fp_value_word[2];
      REG_FP_VALUE + 12: res_reg_rdata = fp_value_word[3];
      REG_FP_VALUE + 16: res_reg_rdata = fp_value_word[4];
      REG_FP_VALUE + 20: res_reg_rdata = fp_value_word[5];
      REG_PEAK_MAG:      res_reg_rdata = WORD_W'(rx_q.fpd.peak_mag);
      REG_NOISE:         res_reg_rdata = WORD_W'(rx_q.fpd.noise);
      REG_THRESHOLD:     res_reg_rdata = WORD_W'(rx_q.fpd.threshold);
      REG_CLOCK_OFFSET:  res_reg_rdata = rx_q.clock_offset;
      REG_NCO_PHASE:     res_reg_rdata = rx_q.nco_phase;
      REG_NCO_FREQ_RX:   res_reg_rdata = rx_q.nco_freq;
      REG_RX_DIAG: begin
        res_reg_rdata[GAIN_W-1:0]    = rx_q.gain;
        res_reg_rdata[16+:SAT_CNT_W] = rx_q.sat_count;
      end
      REG_RX_ACC_COUNT:  res_reg_rdata = WORD_W'(rx_q.acc_count);
      REG_NCO_TIME_LO:   res_reg_rdata = rx_q.nco_time[WORD_W-1:0];
      REG_NCO_TIME_HI:   res_reg_rdata = WORD_W'(nco_time_hi_q);
      REG_STS_INFO: begin
        res_reg_rdata[FRAME_W-1:0]    = sts_q.frame;
        res_reg_rdata[INFO_VALID_BIT] = sts_q.valid;
        res_reg_rdata[INFO_FLAG_BIT]  = sts_q.consistent;
      end
      REG_STS_FP:        res_reg_rdata[OFFSET_W-1:0] = sts_q.fp_offset;
      REG_STS_PEAK:      res_reg_rdata = WORD_W'(sts_q.peak_mag);
      REG_STS_NOISE:     res_reg_rdata = WORD_W'(sts_q.noise);
      REG_PAY_INFO: begin
        res_reg_rdata[FRAME_W-1:0]                 = pay_q.frame;
        res_reg_rdata[INFO_VALID_BIT]              = pay_q.valid;
        res_reg_rdata[INFO_FLAG_BIT]               = pay_q.crc_ok;
        res_reg_rdata[INFO_BYTES_LSB+:PAY_BYTES_W] = pay_q.bytes;
      end
      REG_TX_INFO: begin
        res_reg_rdata[FRAME_W-1:0] = tx_q.frame;
        res_reg_rdata[INFO_VALID_BIT] = tx_q.valid;
      end
      REG_TX_TS_LO:      res_reg_rdata = tx_q.timestamp[WORD_W-1:0];
      REG_TX_TS_HI:      res_reg_rdata = WORD_W'(tx_ts_hi_q);
      REG_LED_INFO: begin
        res_reg_rdata[FRAME_W-1:0] = led_q.frame;
        res_reg_rdata[INFO_VALID_BIT] = led_q.valid;
      end
      REG_LED_RESULT: begin
        res_reg_rdata[LED_IDX_W-1:0] = led_q.found_index;
        res_reg_rdata[16+:LED_IDX_W] = led_q.max_index;
        res_reg_rdata[26+:LED_ADE_W] = led_q.max_value;
      end
      REG_LED_START_LO:  res_reg_rdata = led_q.sweep_start[WORD_W-1:0];
      REG_LED_START_HI:  res_reg_rdata = WORD_W'(led_start_hi_q);
      default:           res_reg_rdata = '0;
    endcase
  end

endmodule
