module itc_dem
  import itc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    input rx_cfg_t     ctl_rx_cfg,
    input cmd_t        ctl_rx_cmd,
    input trk_stream_t trk_dem_stream,
    input sfd_result_t sfd_dem_result,
    input fpd_chan_t   fpd_dem_chan,
    /* verilator lint_on UNUSEDSIGNAL */

    output dem_byte_t   dem_ctl_byte,
    output dem_result_t dem_ctl_result
);

  assign dem_ctl_byte   = '0;
  assign dem_ctl_result = '0;

endmodule
