module itc_ctl
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tb_t  tb_time,
    input logic tb_sync,

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    // only the secure bit is decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq,
    output logic                    rf_rx_on,

    output tb_t          ctl_unit_tb,
    output rx_cfg_t      ctl_rx_cfg,
    output tx_cfg_t      ctl_tx_cfg,
    output led_cfg_t     ctl_led_cfg,
    output cmd_t         ctl_rx_cmd,
    output cmd_t         ctl_tx_cmd,
    output cmd_t         ctl_led_cmd,
    output cir_apb_req_t ctl_cir_rd,
    input  cir_apb_rsp_t cir_ctl_rd,
    output led_rd_req_t  ctl_led_rd,
    input  led_rd_rsp_t  led_ctl_rd,
    output sts_key_t     ctl_sts_key,
    output tx_buf_rsp_t  ctl_tx_buf,

    // fields that duplicate another input or serve other units are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    input rxin_status_t rxin_ctl_status,
    input logic         rxin_ctl_gap,
    input acq_detect_t  acq_ctl_detect,
    input cir_status_t  cir_ctl_status,
    input fpd_result_t  fpd_ctl_result,
    input logic         sfd_ctl_match,
    input sfd_result_t  sfd_ctl_result,
    input trk_result_t  trk_ctl_result,
    input tx_status_t   tx_ctl_status,
    input led_result_t  led_ctl_result,
    input sts_result_t  sts_ctl_result,
    input dem_byte_t    dem_ctl_byte,
    input dem_result_t  dem_ctl_result,
    input tx_buf_req_t  tx_ctl_buf
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic         [       APB_DATA_W-1:0] reg_apb_rdata;
  logic                                 reg_apb_err;
  logic         [       APB_ADDR_W-1:0] apb_reg_addr;
  cir_apb_req_t                         reg_apb_cir;
  led_rd_req_t                          reg_apb_ade;
  logic                                 apb_reg_read;
  logic                                 apb_reg_write;
  logic         [       APB_DATA_W-1:0] res_reg_rdata;

  ctl_cmd_t                             reg_seq_cmd;
  tb_t                                  reg_seq_start_time;
  logic         [           WORD_W-1:0] reg_seq_turn_delay;
  rx_cfg_t                              reg_stg_rx_cfg;
  tx_cfg_t                              reg_stg_tx_cfg;
  led_cfg_t                             reg_stg_led_cfg;
  logic                                 chk_seq_rx_ok;
  logic                                 chk_seq_tx_ok;
  logic                                 chk_seq_led_ok;
  logic                                 chk_apb_code_current;
  logic                                 reg_apb_cmd;
  logic         [        LED_IDX_W-1:0] chk_seq_led_last_index;
  logic         [         LED_TS_W-1:0] chk_seq_led_last_phase;
  led_cfg_t                             stg_led_cfg;

  logic                                 reg_key_write;
  logic                                 reg_buf_write;
  logic         [$clog2(KEY_WORDS)-1:0] reg_key_index;
  logic         [$clog2(BUF_WORDS)-1:0] reg_buf_index;
  logic         [           WORD_W-1:0] reg_wdata;
  logic         [           WORD_W-1:0] reg_wmask;
  logic         [           WORD_W-1:0] buf_reg_tx_rdata;
  logic         [           WORD_W-1:0] buf_reg_rx_rdata;
  logic                                 key_seq_rx_ok;
  logic                                 key_seq_tx_ok;
  logic                                 key_seq_turn_ok;
  logic                                 seq_key_load;
  logic                                 seq_key_rx_range;
  logic                                 seq_buf_rx_write;
  logic                                 seq_buf_rx_clear;

  logic         [           WORD_W-1:0] seq_reg_status_set;
  logic         [           WORD_W-1:0] seq_reg_state;
  logic                                 seq_res_fpd_take;
  logic                                 seq_res_rx_commit;
  logic         [          FRAME_W-1:0] seq_res_rx_frame;
  logic                                 seq_res_rx_invalid;
  logic                                 seq_res_sts_commit;
  logic                                 seq_res_pay_commit;
  logic                                 seq_res_tx_commit;
  logic         [          FRAME_W-1:0] seq_res_tx_frame;
  logic                                 seq_res_led_commit;
  logic         [          FRAME_W-1:0] seq_res_led_frame;

  // CMD of the request, the two low address bits ignored
  assign reg_apb_cmd = paddr[APB_ADDR_W-1:2] == REG_CMD[APB_ADDR_W-1:2];

  // apb completer
  itc_ctl_apb u_apb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .reg_apb_err         (reg_apb_err),
      .reg_apb_cmd         (reg_apb_cmd),
      .reg_apb_cir         (reg_apb_cir),
      .reg_apb_ade         (reg_apb_ade),
      .reg_apb_rdata       (reg_apb_rdata),
      .chk_apb_code_current(chk_apb_code_current),
      .apb_reg_addr        (apb_reg_addr),
      .apb_reg_read        (apb_reg_read),
      .apb_reg_write       (apb_reg_write),
      .ctl_cir_rd          (ctl_cir_rd),
      .cir_ctl_rd          (cir_ctl_rd),
      .ctl_led_rd          (ctl_led_rd),
      .led_ctl_rd          (led_ctl_rd)
  );

  // registers, staging configuration and windows
  itc_ctl_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .pprot_nonsecure   (pprot[1]),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .apb_reg_addr      (apb_reg_addr),
      .apb_reg_read      (apb_reg_read),
      .apb_reg_write     (apb_reg_write),
      .reg_apb_rdata     (reg_apb_rdata),
      .reg_apb_err       (reg_apb_err),
      .reg_apb_cir       (reg_apb_cir),
      .reg_apb_ade       (reg_apb_ade),
      .res_reg_rdata     (res_reg_rdata),
      .reg_key_write     (reg_key_write),
      .reg_buf_write     (reg_buf_write),
      .reg_key_index     (reg_key_index),
      .reg_buf_index     (reg_buf_index),
      .reg_wdata         (reg_wdata),
      .reg_wmask         (reg_wmask),
      .buf_reg_tx_rdata  (buf_reg_tx_rdata),
      .buf_reg_rx_rdata  (buf_reg_rx_rdata),
      .ctl_unit_tb       (ctl_unit_tb),
      .seq_reg_state     (seq_reg_state),
      .seq_reg_status_set(seq_reg_status_set),
      .reg_seq_cmd       (reg_seq_cmd),
      .reg_seq_start_time(reg_seq_start_time),
      .reg_seq_turn_delay(reg_seq_turn_delay),
      .reg_stg_rx_cfg    (reg_stg_rx_cfg),
      .reg_stg_tx_cfg    (reg_stg_tx_cfg),
      .reg_stg_led_cfg   (reg_stg_led_cfg),
      .irq               (irq)
  );

  // configuration checks
  itc_ctl_check u_check (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_chk_rx_cfg        (reg_stg_rx_cfg),
      .reg_chk_tx_cfg        (reg_stg_tx_cfg),
      .reg_chk_led_cfg       (reg_stg_led_cfg),
      .chk_seq_rx_ok         (chk_seq_rx_ok),
      .chk_seq_tx_ok         (chk_seq_tx_ok),
      .chk_seq_led_ok        (chk_seq_led_ok),
      .chk_apb_code_current  (chk_apb_code_current),
      .chk_seq_led_last_index(chk_seq_led_last_index),
      .chk_seq_led_last_phase(chk_seq_led_last_phase)
  );

  always_comb begin
    stg_led_cfg            = reg_stg_led_cfg;
    stg_led_cfg.last_index = chk_seq_led_last_index;
    stg_led_cfg.last_phase = chk_seq_led_last_phase;
  end

  // key window and counter checks
  itc_ctl_key u_key (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_key_write   (reg_key_write),
      .reg_key_index   (reg_key_index),
      .reg_wdata       (reg_wdata),
      .reg_wmask       (reg_wmask),
      .reg_key_blocks  (reg_stg_rx_cfg.sts.blocks),
      .seq_key_load    (seq_key_load),
      .seq_key_rx_range(seq_key_rx_range),
      .ctl_sts_key     (ctl_sts_key),
      .key_seq_rx_ok   (key_seq_rx_ok),
      .key_seq_tx_ok   (key_seq_tx_ok),
      .key_seq_turn_ok (key_seq_turn_ok)
  );

  // payload buffers
  itc_ctl_buf u_buf (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_buf_write   (reg_buf_write),
      .reg_buf_index   (reg_buf_index),
      .reg_wdata       (reg_wdata),
      .reg_wmask       (reg_wmask),
      .buf_reg_tx_rdata(buf_reg_tx_rdata),
      .buf_reg_rx_rdata(buf_reg_rx_rdata),
      .tx_ctl_buf      (tx_ctl_buf),
      .ctl_tx_buf      (ctl_tx_buf),
      .seq_buf_rx_write(seq_buf_rx_write),
      .seq_buf_rx_clear(seq_buf_rx_clear),
      .dem_ctl_byte    (dem_ctl_byte)
  );

  // sequencing
  itc_ctl_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .tb_time           (tb_time),
      .tb_sync           (tb_sync),
      .reg_seq_cmd       (reg_seq_cmd),
      .reg_seq_start_time(reg_seq_start_time),
      .reg_seq_turn_delay(reg_seq_turn_delay),
      .reg_stg_rx_cfg    (reg_stg_rx_cfg),
      .reg_stg_tx_cfg    (reg_stg_tx_cfg),
      .reg_stg_led_cfg   (stg_led_cfg),
      .chk_seq_rx_ok     (chk_seq_rx_ok),
      .chk_seq_tx_ok     (chk_seq_tx_ok),
      .chk_seq_led_ok    (chk_seq_led_ok),
      .key_seq_rx_ok     (key_seq_rx_ok),
      .key_seq_tx_ok     (key_seq_tx_ok),
      .key_seq_turn_ok   (key_seq_turn_ok),
      .rxin_ctl_gap      (rxin_ctl_gap),
      .acq_ctl_detect    (acq_ctl_detect.valid),
      .cir_ctl_acc_done  (cir_ctl_status.acc_done),
      .cir_ctl_acc_count (cir_ctl_status.acc_count),
      .fpd_ctl_valid     (fpd_ctl_result.valid),
      .sfd_ctl_match     (sfd_ctl_match),
      .sfd_ctl_valid     (sfd_ctl_result.valid),
      .sfd_ctl_cir_short (sfd_ctl_result.cir_short),
      .tx_ctl_done       (tx_ctl_status.done),
      .tx_ctl_late       (tx_ctl_status.late),
      .tx_ctl_ts_valid   (tx_ctl_status.ts_valid),
      .tx_ctl_marker_time(tx_ctl_status.marker_time),
      .led_ctl_valid     (led_ctl_result.valid),
      .led_ctl_late      (led_ctl_result.late),
      .sts_ctl_valid     (sts_ctl_result.valid),
      .sts_ctl_consistent(sts_ctl_result.consistent),
      .dem_ctl_valid     (dem_ctl_result.valid),
      .dem_ctl_crc_ok    (dem_ctl_result.crc_ok),
      .dem_ctl_byte_valid(dem_ctl_byte.valid),
      .ctl_unit_tb       (ctl_unit_tb),
      .ctl_rx_cfg        (ctl_rx_cfg),
      .ctl_tx_cfg        (ctl_tx_cfg),
      .ctl_led_cfg       (ctl_led_cfg),
      .ctl_rx_cmd        (ctl_rx_cmd),
      .ctl_tx_cmd        (ctl_tx_cmd),
      .ctl_led_cmd       (ctl_led_cmd),
      .rf_rx_on          (rf_rx_on),
      .seq_reg_status_set(seq_reg_status_set),
      .seq_reg_state     (seq_reg_state),
      .seq_key_load      (seq_key_load),
      .seq_key_rx_range  (seq_key_rx_range),
      .seq_buf_rx_write  (seq_buf_rx_write),
      .seq_buf_rx_clear  (seq_buf_rx_clear),
      .seq_res_fpd_take  (seq_res_fpd_take),
      .seq_res_rx_commit (seq_res_rx_commit),
      .seq_res_sts_commit(seq_res_sts_commit),
      .seq_res_pay_commit(seq_res_pay_commit),
      .seq_res_rx_frame  (seq_res_rx_frame),
      .seq_res_rx_invalid(seq_res_rx_invalid),
      .seq_res_tx_commit (seq_res_tx_commit),
      .seq_res_tx_frame  (seq_res_tx_frame),
      .seq_res_led_commit(seq_res_led_commit),
      .seq_res_led_frame (seq_res_led_frame)
  );

  // committed result groups
  itc_ctl_res u_res (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_reg_addr        (apb_reg_addr),
      .apb_reg_read        (apb_reg_read),
      .res_reg_rdata       (res_reg_rdata),
      .seq_res_fpd_take    (seq_res_fpd_take),
      .seq_res_rx_commit   (seq_res_rx_commit),
      .seq_res_rx_frame    (seq_res_rx_frame),
      .seq_res_rx_invalid  (seq_res_rx_invalid),
      .seq_res_sts_commit  (seq_res_sts_commit),
      .seq_res_pay_commit  (seq_res_pay_commit),
      .seq_res_tx_commit   (seq_res_tx_commit),
      .seq_res_tx_frame    (seq_res_tx_frame),
      .seq_res_led_commit  (seq_res_led_commit),
      .seq_res_led_frame   (seq_res_led_frame),
      .fpd_ctl_result      (fpd_ctl_result),
      .sfd_ctl_timestamp   (sfd_ctl_result.timestamp),
      .sfd_ctl_centre_time (sfd_ctl_result.centre_time),
      .sfd_ctl_centre_phase(sfd_ctl_result.centre_phase),
      .sfd_ctl_centre_freq (sfd_ctl_result.centre_freq),
      .trk_ctl_result      (trk_ctl_result),
      .rxin_ctl_gain       (rxin_ctl_status.gain),
      .rxin_ctl_sat_count  (rxin_ctl_status.sat_count),
      .cir_ctl_acc_count   (cir_ctl_status.acc_count),
      .tx_ctl_timestamp    (tx_ctl_status.timestamp),
      .led_ctl_result      (led_ctl_result),
      .sts_ctl_result      (sts_ctl_result),
      .dem_ctl_result      (dem_ctl_result)
  );

endmodule
