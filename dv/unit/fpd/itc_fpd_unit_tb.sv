module itc_fpd_unit_tb
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CODE_LEN_W-1:0] code_len,
    input tap_t                  peak_tap,
    input logic [           7:0] noise_mult,
    input logic [           7:0] peak_frac,
    input tap_t                  sb_window,
    input logic [           3:0] noise_log2,
    input logic [CHAN_LEN_W-1:0] chan_window,
    input logic [STS_BLOCKS_W-1:0] sts_blocks,

    input logic start,
    input logic abort,
    input logic acc_done,
    input logic sts_done,

    input logic                    mem_write,
    input logic                    mem_bank,
    input tap_t                    mem_tap,
    input logic signed [CIR_W-1:0] mem_i,
    input logic signed [CIR_W-1:0] mem_q,

    output logic                       unit_valid,
    output tap_t                       unit_peak_tap,
    output logic        [   MAG_W-1:0] unit_peak_mag,
    output logic        [   MAG_W-1:0] unit_noise,
    output logic        [   MAG_W-1:0] unit_threshold,
    output tap_t                       unit_fp_tap,
    output logic signed [OFFSET_W-1:0] unit_fp_offset,
    output logic signed [  FRAC_W-1:0] unit_fp_frac,
    output logic        [ 6*CIR_W-1:0] unit_fp_val,

    output logic                       sts_valid,
    output tap_t                       sts_peak_tap,
    output logic        [   MAG_W-1:0] sts_peak_mag,
    output logic        [   MAG_W-1:0] sts_noise,
    output tap_t                       sts_fp_tap,
    output logic signed [OFFSET_W-1:0] sts_fp_offset,
    output logic signed [  FRAC_W-1:0] sts_fp_frac,

    output logic                    chan_valid,
    output logic                    chan_last,
    output logic signed [CIR_W-1:0] chan_i,
    output logic signed [CIR_W-1:0] chan_q,

    output logic read_req,
    output logic read_bank
);

  rx_cfg_t                      rx_cfg;
  cmd_t                         rx_cmd;
  cir_status_t                  status;
  cir_rd_req_t                  read;
  cir_rd_rsp_t                  answer;
  fpd_result_t                  unit_result;
  fpd_result_t                  sts_result;
  fpd_chan_t                    chan;

  cir_val_t                     memory        [CIR_BANKS][CIR_TAPS];
  logic                         read_valid_s1;
  logic                         read_bank_s1;
  logic        [CIR_ADDR_W-1:0] read_addr_s1;

  always_comb begin
    rx_cfg                 = '0;
    rx_cfg.code.len        = code_len;
    rx_cfg.cir.peak_tap    = peak_tap;
    rx_cfg.fpd.noise_mult  = noise_mult;
    rx_cfg.fpd.peak_frac   = peak_frac;
    rx_cfg.fpd.sb_window   = sb_window;
    rx_cfg.fpd.noise_log2  = noise_log2;
    rx_cfg.fpd.chan_window = chan_window;
    rx_cfg.sts.blocks      = sts_blocks;
    rx_cmd                 = '0;
    rx_cmd.start           = start;
    rx_cmd.abort           = abort;
    status                 = '0;
    status.acc_done        = acc_done;
    status.sts_done        = sts_done;
  end

  // cir bank model, word reads answered two cycles later
  always_ff @(posedge clk) begin
    if (mem_write) begin
      memory[mem_bank][mem_tap] <= '{i: mem_i, q: mem_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      answer.valid  <= 1'b0;
    end else begin
      read_valid_s1 <= read.req;
      answer.valid  <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read.req) begin
      read_bank_s1 <= read.bank;
      read_addr_s1 <= read.addr;
    end
    if (read_valid_s1) begin
      for (int k = 0; k < CIR_TAPS_PER_WORD; k++) begin
        answer.data[k] <= memory[read_bank_s1][{read_addr_s1, 3'(k)}];
      end
    end
  end

  itc_fpd u_fpd (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rx_cfg     (rx_cfg),
      .ctl_rx_cmd     (rx_cmd),
      .cir_fpd_status (status),
      .fpd_cir_rd     (read),
      .cir_fpd_rd     (answer),
      .fpd_unit_result(unit_result),
      .fpd_sts_result (sts_result),
      .fpd_dem_chan   (chan)
  );

  assign unit_valid     = unit_result.valid;
  assign unit_peak_tap  = unit_result.peak_tap;
  assign unit_peak_mag  = unit_result.peak_mag;
  assign unit_noise     = unit_result.noise;
  assign unit_threshold = unit_result.threshold;
  assign unit_fp_tap    = unit_result.fp_tap;
  assign unit_fp_offset = unit_result.fp_offset;
  assign unit_fp_frac   = unit_result.fp_frac;
  assign unit_fp_val    = {unit_result.fp_val[2], unit_result.fp_val[1], unit_result.fp_val[0]};
  assign sts_valid      = sts_result.valid;
  assign sts_peak_tap   = sts_result.peak_tap;
  assign sts_peak_mag   = sts_result.peak_mag;
  assign sts_noise      = sts_result.noise;
  assign sts_fp_tap     = sts_result.fp_tap;
  assign sts_fp_offset  = sts_result.fp_offset;
  assign sts_fp_frac    = sts_result.fp_frac;
  assign chan_valid     = chan.valid;
  assign chan_last      = chan.last;
  assign chan_i         = chan.val.i;
  assign chan_q         = chan.val.q;
  assign read_req       = read.req;
  assign read_bank      = read.bank;

endmodule
