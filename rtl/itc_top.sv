module itc_top
  import itc_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  input  logic                                adc_valid,
  input  logic [LANES-1:0][ADC_W-1:0]         adc_i,
  input  logic [LANES-1:0][ADC_W-1:0]         adc_q,

  input  logic [TB_W-1:0]                     tb_time,
  input  logic                                tb_sync,

  input  logic                                led_de,
  output logic [LANES-1:0]                    led_int_plus,
  output logic [LANES-1:0]                    led_int_minus,
  output logic [LANES-1:0]                    led_dump,
  output logic [LANES-1:0]                    led_reset,

  output logic [GAIN_W-1:0]                   agc_gain,
  output logic                                agc_gain_update,
  input  logic                                agc_gain_settled,

  output logic [LANES-1:0]                    tx_pulse_pos,
  output logic [LANES-1:0]                    tx_pulse_neg,
  output logic [FINE_W-1:0]                   tx_fine_delay,

  output logic                                rf_rx_on,
  output logic                                rf_tx_on,
  output logic                                rf_listen_on,

  input  logic                                psel,
  input  logic                                penable,
  input  logic                                pwrite,
  input  logic [APB_ADDR_W-1:0]               paddr,
  input  logic [APB_DATA_W-1:0]               pwdata,
  input  logic [APB_DATA_W/8-1:0]             pstrb,
  input  logic [2:0]                          pprot,
  output logic [APB_DATA_W-1:0]               prdata,
  output logic                                pready,
  output logic                                pslverr,

  output logic                                irq
);

  logic            rst_sync_n;

  tb_t             ctl_unit_tb;
  rx_cfg_t         ctl_rx_cfg;
  tx_cfg_t         ctl_tx_cfg;
  led_cfg_t        ctl_led_cfg;
  cmd_t            ctl_rx_cmd;
  cmd_t            ctl_tx_cmd;
  cmd_t            ctl_led_cmd;
  cir_apb_req_t    ctl_cir_rd;
  cir_apb_rsp_t    cir_ctl_rd;
  led_rd_req_t     ctl_led_rd;
  led_rd_rsp_t     led_ctl_rd;

  rxin_stream_t    rxin_trk_stream;
  rxin_status_t    rxin_ctl_status;
  logic            rxin_ctl_gap;
  trk_nco_t        trk_rxin_nco;
  logic            cir_rxin_lock;

  trk_stream_t     trk_acq_stream;
  trk_sym_t        trk_sfd_sym;
  trk_result_t     trk_ctl_result;
  acq_detect_t     acq_trk_detect;
  sfd_decision_t   sfd_trk_decision;

  acq_stream_t     acq_unit_stream;
  cir_tl_stream_t  cir_acq_tl;
  led_phase_t      led_acq_phase;

  cir_status_t     cir_unit_status;
  cir_rd_req_t     fpd_cir_rd;
  cir_rd_rsp_t     cir_fpd_rd;

  fpd_result_t     fpd_unit_result;
  fpd_result_t     fpd_sts_result;
  fpd_chan_t       fpd_dem_chan;
  logic            sfd_unit_match;
  sfd_result_t     sfd_ctl_result;

  sts_key_t        ctl_sts_key;
  sts_code_t       sts_acq_code;
  sts_code_t       sts_tx_code;
  logic            acq_sts_take;
  logic            tx_sts_take;
  sts_result_t     sts_ctl_result;

  dem_byte_t       dem_ctl_byte;
  dem_result_t     dem_ctl_result;
  tx_buf_req_t     tx_ctl_buf;
  tx_buf_rsp_t     ctl_tx_buf;

  tx_status_t      tx_ctl_status;
  led_result_t     led_ctl_result;

  // reset release
  itc_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // registers and sequencing
  itc_ctl u_ctl (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .tb_time         (tb_time),
    .tb_sync         (tb_sync),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pprot           (pprot),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .rf_rx_on        (rf_rx_on),
    .ctl_unit_tb     (ctl_unit_tb),
    .ctl_rx_cfg      (ctl_rx_cfg),
    .ctl_tx_cfg      (ctl_tx_cfg),
    .ctl_led_cfg     (ctl_led_cfg),
    .ctl_rx_cmd      (ctl_rx_cmd),
    .ctl_tx_cmd      (ctl_tx_cmd),
    .ctl_led_cmd     (ctl_led_cmd),
    .ctl_cir_rd      (ctl_cir_rd),
    .cir_ctl_rd      (cir_ctl_rd),
    .ctl_led_rd      (ctl_led_rd),
    .led_ctl_rd      (led_ctl_rd),
    .ctl_sts_key     (ctl_sts_key),
    .ctl_tx_buf      (ctl_tx_buf),
    .rxin_ctl_status (rxin_ctl_status),
    .rxin_ctl_gap    (rxin_ctl_gap),
    .acq_ctl_detect  (acq_trk_detect),
    .cir_ctl_status  (cir_unit_status),
    .fpd_ctl_result  (fpd_unit_result),
    .sfd_ctl_match   (sfd_unit_match),
    .sfd_ctl_result  (sfd_ctl_result),
    .trk_ctl_result  (trk_ctl_result),
    .tx_ctl_status   (tx_ctl_status),
    .led_ctl_result  (led_ctl_result),
    .sts_ctl_result  (sts_ctl_result),
    .dem_ctl_byte    (dem_ctl_byte),
    .dem_ctl_result  (dem_ctl_result),
    .tx_ctl_buf      (tx_ctl_buf)
  );

  // receive front end
  itc_rxin u_rxin (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .adc_valid       (adc_valid),
    .adc_i           (adc_i),
    .adc_q           (adc_q),
    .ctl_unit_tb     (ctl_unit_tb),
    .ctl_rx_cfg      (ctl_rx_cfg),
    .ctl_rx_cmd      (ctl_rx_cmd),
    .agc_gain        (agc_gain),
    .agc_gain_update (agc_gain_update),
    .agc_gain_settled(agc_gain_settled),
    .trk_rxin_nco    (trk_rxin_nco),
    .cir_rxin_lock   (cir_rxin_lock),
    .rxin_trk_stream (rxin_trk_stream),
    .rxin_ctl_status (rxin_ctl_status),
    .rxin_ctl_gap    (rxin_ctl_gap)
  );

  // symbol framing and loops
  itc_trk u_trk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .ctl_rx_cfg      (ctl_rx_cfg),
    .ctl_rx_cmd      (ctl_rx_cmd),
    .rxin_trk_stream (rxin_trk_stream),
    .acq_trk_detect  (acq_trk_detect),
    .sfd_trk_decision(sfd_trk_decision),
    .sfd_trk_match   (sfd_unit_match),
    .acq_trk_stream  (acq_unit_stream),
    .trk_acq_stream  (trk_acq_stream),
    .trk_sfd_sym     (trk_sfd_sym),
    .trk_rxin_nco    (trk_rxin_nco),
    .trk_ctl_result  (trk_ctl_result)
  );

  // correlator and acquisition
  itc_acq u_acq (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .ctl_rx_cfg     (ctl_rx_cfg),
    .ctl_rx_cmd     (ctl_rx_cmd),
    .trk_acq_stream (trk_acq_stream),
    .cir_acq_tl     (cir_acq_tl),
    .led_acq_phase  (led_acq_phase),
    .sfd_acq_match  (sfd_unit_match),
    .sts_acq_code   (sts_acq_code),
    .acq_sts_take   (acq_sts_take),
    .acq_unit_stream(acq_unit_stream),
    .acq_trk_detect (acq_trk_detect)
  );

  // channel impulse response banks
  itc_cir u_cir (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .ctl_rx_cfg     (ctl_rx_cfg),
    .ctl_rx_cmd     (ctl_rx_cmd),
    .acq_cir_stream (acq_unit_stream),
    .cir_acq_tl     (cir_acq_tl),
    .cir_rxin_lock  (cir_rxin_lock),
    .cir_unit_status(cir_unit_status),
    .fpd_cir_rd     (fpd_cir_rd),
    .cir_fpd_rd     (cir_fpd_rd),
    .ctl_cir_rd     (ctl_cir_rd),
    .cir_ctl_rd     (cir_ctl_rd)
  );

  // first path
  itc_fpd u_fpd (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .ctl_rx_cfg     (ctl_rx_cfg),
    .ctl_rx_cmd     (ctl_rx_cmd),
    .cir_fpd_status (cir_unit_status),
    .fpd_cir_rd     (fpd_cir_rd),
    .cir_fpd_rd     (cir_fpd_rd),
    .fpd_unit_result(fpd_unit_result),
    .fpd_sts_result (fpd_sts_result),
    .fpd_dem_chan   (fpd_dem_chan)
  );

  // start of frame and timestamp
  itc_sfd u_sfd (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .ctl_rx_cfg      (ctl_rx_cfg),
    .ctl_rx_cmd      (ctl_rx_cmd),
    .acq_sfd_stream  (acq_unit_stream),
    .trk_sfd_sym     (trk_sfd_sym),
    .fpd_sfd_result  (fpd_unit_result),
    .cir_sfd_status  (cir_unit_status),
    .sfd_trk_decision(sfd_trk_decision),
    .sfd_ctl_match   (sfd_unit_match),
    .sfd_ctl_result  (sfd_ctl_result)
  );

  // sequence check
  itc_sts u_sts (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .ctl_rx_cfg     (ctl_rx_cfg),
    .ctl_tx_cfg     (ctl_tx_cfg),
    .ctl_rx_cmd     (ctl_rx_cmd),
    .ctl_tx_cmd     (ctl_tx_cmd),
    .ctl_sts_key    (ctl_sts_key),
    .sfd_sts_match  (sfd_unit_match),
    .fpd_unit_result(fpd_unit_result),
    .fpd_sts_result (fpd_sts_result),
    .acq_sts_take   (acq_sts_take),
    .tx_sts_take    (tx_sts_take),
    .sts_acq_code   (sts_acq_code),
    .sts_tx_code    (sts_tx_code),
    .sts_ctl_result (sts_ctl_result)
  );

  // payload demodulation and decoding
  itc_dem u_dem (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .ctl_rx_cfg    (ctl_rx_cfg),
    .ctl_rx_cmd    (ctl_rx_cmd),
    .trk_dem_stream(trk_acq_stream),
    .sfd_dem_result(sfd_ctl_result),
    .fpd_dem_result(fpd_unit_result),
    .fpd_dem_chan  (fpd_dem_chan),
    .dem_ctl_byte  (dem_ctl_byte),
    .dem_ctl_result(dem_ctl_result)
  );

  // transmit
  itc_tx u_tx (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .ctl_unit_tb  (ctl_unit_tb),
    .ctl_tx_cfg   (ctl_tx_cfg),
    .ctl_tx_cmd   (ctl_tx_cmd),
    .sts_tx_code  (sts_tx_code),
    .ctl_tx_buf   (ctl_tx_buf),
    .tx_sts_take  (tx_sts_take),
    .tx_ctl_buf   (tx_ctl_buf),
    .tx_pulse_pos (tx_pulse_pos),
    .tx_pulse_neg (tx_pulse_neg),
    .tx_fine_delay(tx_fine_delay),
    .rf_tx_on     (rf_tx_on),
    .tx_ctl_status(tx_ctl_status)
  );

  // listen sequencer
  itc_led u_led (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .led_de        (led_de),
    .tb_time       (tb_time),
    .ctl_unit_tb   (ctl_unit_tb),
    .ctl_led_cfg   (ctl_led_cfg),
    .ctl_led_cmd   (ctl_led_cmd),
    .ctl_led_rd    (ctl_led_rd),
    .led_ctl_rd    (led_ctl_rd),
    .led_int_plus  (led_int_plus),
    .led_int_minus (led_int_minus),
    .led_dump      (led_dump),
    .led_reset     (led_reset),
    .rf_listen_on  (rf_listen_on),
    .led_acq_phase (led_acq_phase),
    .led_ctl_result(led_ctl_result)
  );

endmodule
