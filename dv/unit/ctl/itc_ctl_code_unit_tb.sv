module itc_ctl_code_unit_tb
  import itc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [  CODE_LEN_W-1:0] code_len,
    input  logic [CODE_LEN_MAX-1:0] code_pos,
    input  logic [CODE_LEN_MAX-1:0] code_neg,
    input  logic [             7:0] peak_frac,
    input  tap_t                    sb_window,
    output logic                    code_ok,
    output logic                    code_current
);

  rx_cfg_t rx_cfg;

  always_comb begin
    rx_cfg               = '0;
    rx_cfg.code.len      = code_len;
    rx_cfg.code.pos      = code_pos;
    rx_cfg.code.neg      = code_neg;
    rx_cfg.fpd.peak_frac = peak_frac;
    rx_cfg.fpd.sb_window = sb_window;
  end

  itc_ctl_code_check u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_code_rx_cfg (rx_cfg),
      .code_chk_ok     (code_ok),
      .code_chk_current(code_current)
  );

endmodule
