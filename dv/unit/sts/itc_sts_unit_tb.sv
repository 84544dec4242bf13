module itc_sts_unit_tb
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // core alone
    input  logic             aes_start,
    input  logic             aes_abort,
    input  logic [AES_W-1:0] aes_key,
    input  logic [AES_W-1:0] aes_block_in,
    output logic             aes_busy,
    output logic             aes_done,
    output logic [AES_W-1:0] aes_block_out,

    // whole unit
    input logic                    rx_start,
    input logic                    rx_abort,
    input logic                    tx_start,
    input logic                    tx_abort,
    input logic [STS_BLOCKS_W-1:0] rx_blocks,
    input logic [STS_BLOCKS_W-1:0] tx_blocks,
    input logic [   STS_TOL_W-1:0] tolerance,
    input logic [    STS_PN_W-1:0] pn_floor,
    input logic [       AES_W-1:0] key,
    input logic [       AES_W-1:0] tx_counter,
    input logic [       AES_W-1:0] rx_counter,
    input logic                    match,
    input logic                    unit_valid,
    input logic [    OFFSET_W-1:0] unit_offset,
    input logic                    sequence_valid,
    input logic [    OFFSET_W-1:0] sequence_offset,
    input logic [       MAG_W-1:0] sequence_peak,
    input logic [       MAG_W-1:0] sequence_noise,
    input logic                    acq_take,
    input logic                    tx_take,

    output logic                    acq_valid,
    output logic [STS_BLOCKS_W-1:0] acq_block,
    output logic [CODE_LEN_MAX-1:0] acq_neg,
    output logic                    tx_valid,
    output logic [STS_BLOCKS_W-1:0] tx_block,
    output logic [CODE_LEN_MAX-1:0] tx_neg,
    output logic                    result_valid,
    output logic                    result_consistent,
    output logic [    OFFSET_W-1:0] result_offset,
    output logic [       MAG_W-1:0] result_peak,
    output logic [       MAG_W-1:0] result_noise
);

  rx_cfg_t     rx_cfg;
  tx_cfg_t     tx_cfg;
  cmd_t        rx_cmd;
  cmd_t        tx_cmd;
  sts_key_t    sts_key;
  fpd_result_t unit_result;
  fpd_result_t sequence_result;
  sts_code_t   acq_code;
  sts_code_t   tx_code;
  sts_result_t result;

  itc_sts_aes u_aes (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (aes_start),
      .abort    (aes_abort),
      .key      (aes_key),
      .block_in (aes_block_in),
      .busy     (aes_busy),
      .done     (aes_done),
      .block_out(aes_block_out)
  );

  always_comb begin
    rx_cfg                      = '0;
    rx_cfg.sts.blocks           = rx_blocks;
    rx_cfg.sts.tolerance        = tolerance;
    rx_cfg.sts.pn_floor         = pn_floor;
    tx_cfg                      = '0;
    tx_cfg.sts.blocks           = tx_blocks;
    rx_cmd                      = '0;
    rx_cmd.start                = rx_start;
    rx_cmd.abort                = rx_abort;
    tx_cmd                      = '0;
    tx_cmd.start                = tx_start;
    tx_cmd.abort                = tx_abort;
    sts_key.key                 = key;
    sts_key.tx_counter          = tx_counter;
    sts_key.rx_counter          = rx_counter;
    unit_result                 = '0;
    unit_result.valid           = unit_valid;
    unit_result.fp_offset       = unit_offset;
    sequence_result             = '0;
    sequence_result.valid       = sequence_valid;
    sequence_result.fp_offset   = sequence_offset;
    sequence_result.peak_mag    = sequence_peak;
    sequence_result.noise       = sequence_noise;
  end

  itc_sts u_sts (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rx_cfg     (rx_cfg),
      .ctl_tx_cfg     (tx_cfg),
      .ctl_rx_cmd     (rx_cmd),
      .ctl_tx_cmd     (tx_cmd),
      .ctl_sts_key    (sts_key),
      .sfd_sts_match  (match),
      .fpd_unit_result(unit_result),
      .fpd_sts_result (sequence_result),
      .acq_sts_take   (acq_take),
      .tx_sts_take    (tx_take),
      .sts_acq_code   (acq_code),
      .sts_tx_code    (tx_code),
      .sts_ctl_result (result)
  );

  assign acq_valid         = acq_code.valid;
  assign acq_block         = acq_code.block;
  assign acq_neg           = acq_code.neg;
  assign tx_valid          = tx_code.valid;
  assign tx_block          = tx_code.block;
  assign tx_neg            = tx_code.neg;
  assign result_valid      = result.valid;
  assign result_consistent = result.consistent;
  assign result_offset     = result.fp_offset;
  assign result_peak       = result.peak_mag;
  assign result_noise      = result.noise;

endmodule
