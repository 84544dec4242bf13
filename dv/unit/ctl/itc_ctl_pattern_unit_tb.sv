module itc_ctl_pattern_unit_tb
  import itc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [  SFD_LEN_W-1:0] sfd_len,
    input  logic [SFD_LEN_MAX-1:0] sfd_pos,
    input  logic [SFD_LEN_MAX-1:0] sfd_neg,
    input  logic [            4:0] sfd_match_min,
    output logic                   pattern_ok
);

  sfd_cfg_t sfd;

  always_comb begin
    sfd.len       = sfd_len;
    sfd.pos       = sfd_pos;
    sfd.neg       = sfd_neg;
    sfd.match_min = sfd_match_min;
  end

  itc_ctl_pattern u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_pat_sfd_cfg(sfd),
      .pat_chk_ok     (pattern_ok)
  );

endmodule
