module itc_sts
  import itc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    input rx_cfg_t     ctl_rx_cfg,
    input tx_cfg_t     ctl_tx_cfg,
    input cmd_t        ctl_rx_cmd,
    input cmd_t        ctl_tx_cmd,
    input sts_key_t    ctl_sts_key,
    input logic        sfd_sts_match,
    input fpd_result_t fpd_unit_result,
    input fpd_result_t fpd_sts_result,
    input logic        acq_sts_take,
    input logic        tx_sts_take,
    /* verilator lint_on UNUSEDSIGNAL */

    output sts_code_t   sts_acq_code,
    output sts_code_t   sts_tx_code,
    output sts_result_t sts_ctl_result
);

  assign sts_acq_code   = '0;
  assign sts_tx_code    = '0;
  assign sts_ctl_result = '0;

endmodule
