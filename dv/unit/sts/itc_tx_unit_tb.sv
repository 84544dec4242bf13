module itc_tx_unit_tb
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tb_t tb_load,
    input logic tb_load_enable,

    input logic                  tx_start,
    input logic                  tx_abort,
    input logic [           1:0] tx_when,
    input tb_t                   tx_time_at,
    input logic [CODE_LEN_W-1:0] code_len,
    input logic [CODE_LEN_MAX-1:0] code_pos,
    input logic [CODE_LEN_MAX-1:0] code_neg,
    input logic [NPRE_W-1:0] npre,
    input logic [SFD_LEN_W-1:0] sfd_len,
    input logic [SFD_LEN_MAX-1:0] sfd_pos,
    input logic [SFD_LEN_MAX-1:0] sfd_neg,
    input logic [ANT_DELAY_W-1:0] ant_delay,
    input logic [STS_BLOCKS_W-1:0] blocks,
    input logic [PAY_SYM_W-1:0] sym_ns,
    input logic [BURST_W-1:0] burst,
    input logic [PAY_BYTES_W-1:0] bytes,
    input logic [BURST_MAX-1:0] burst_code,
    input logic [PAY_GAP_W-1:0] gap_ns,
    input logic [AES_W-1:0] key,
    input logic [AES_W-1:0] counter,
    input logic [PAY_BYTES_MAX*8-1:0] buffer,

    output tb_t tb_time,
    output logic [LANES-1:0] pulse_pos,
    output logic [LANES-1:0] pulse_neg,
    output logic [FINE_W-1:0] fine_delay,
    output logic rf_on,
    output logic busy,
    output logic done,
    output logic late,
    output tb_t timestamp,
    output tb_t marker_time,
    output logic take,
    output logic buffer_req
);

  tb_t         unit_tb;
  tx_cfg_t     tx_cfg;
  rx_cfg_t     rx_cfg;
  cmd_t        tx_cmd;
  sts_key_t    sts_key;
  sts_code_t   tx_code;
  sts_code_t   acq_code;
  sts_result_t sts_result;
  tx_buf_req_t buf_req;
  tx_buf_rsp_t buf_rsp;
  tx_status_t  status;

  // timebase, one cycle later at the unit as at the top level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_time <= '0;
      unit_tb <= '0;
    end else begin
      tb_time <= tb_load_enable ? tb_load : tb_time + tb_t'(TB_STEP);
      unit_tb <= tb_time;
    end
  end

  always_comb begin
    tx_cfg              = '0;
    tx_cfg.code.len     = code_len;
    tx_cfg.code.pos     = code_pos;
    tx_cfg.code.neg     = code_neg;
    tx_cfg.npre         = npre;
    tx_cfg.sfd.len      = sfd_len;
    tx_cfg.sfd.pos      = sfd_pos;
    tx_cfg.sfd.neg      = sfd_neg;
    tx_cfg.ant_delay    = ant_delay;
    tx_cfg.sts.blocks   = blocks;
    tx_cfg.pay.sym_ns   = sym_ns;
    tx_cfg.pay.burst    = burst;
    tx_cfg.pay.bytes    = bytes;
    tx_cfg.pay.burst_code = burst_code;
    tx_cfg.pay.gap_ns   = gap_ns;
    rx_cfg              = '0;
    tx_cmd              = '0;
    tx_cmd.start        = tx_start;
    tx_cmd.abort        = tx_abort;
    tx_cmd.when         = when_e'(tx_when);
    tx_cmd.time_at      = tx_time_at;
    sts_key.key         = key;
    sts_key.tx_counter  = counter;
    sts_key.rx_counter  = '0;
  end

  // TX_BUF answered one cycle after the request, as the control unit does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rsp <= '0;
    end else begin
      buf_rsp.valid <= buf_req.req;
      buf_rsp.data  <= buffer[8*buf_req.index+:8];
    end
  end

  itc_sts u_sts (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rx_cfg     (rx_cfg),
      .ctl_tx_cfg     (tx_cfg),
      .ctl_rx_cmd     ('0),
      .ctl_tx_cmd     (tx_cmd),
      .ctl_sts_key    (sts_key),
      .sfd_sts_match  (1'b0),
      .fpd_unit_result('0),
      .fpd_sts_result ('0),
      .acq_sts_take   (1'b0),
      .tx_sts_take    (take),
      .sts_acq_code   (acq_code),
      .sts_tx_code    (tx_code),
      .sts_ctl_result (sts_result)
  );

  itc_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_unit_tb  (unit_tb),
      .ctl_tx_cmd   (tx_cmd),
      .ctl_tx_cfg   (tx_cfg),
      .sts_tx_code  (tx_code),
      .ctl_tx_buf   (buf_rsp),
      .tx_sts_take  (take),
      .tx_ctl_buf   (buf_req),
      .tx_pulse_pos (pulse_pos),
      .tx_pulse_neg (pulse_neg),
      .tx_fine_delay(fine_delay),
      .rf_tx_on     (rf_on),
      .tx_ctl_status(status)
  );

  assign busy        = status.busy;
  assign done        = status.done;
  assign late        = status.late;
  assign timestamp   = status.timestamp;
  assign marker_time = status.marker_time;
  assign buffer_req  = buf_req.req;

endmodule
