module itc_sfd_div_unit_tb
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,

    input logic signed [               63:0] wide_sum,
    input logic signed [NCO_W+ACC_SYM_W-1:0] narrow_sum,
    input logic        [      ACC_SYM_W-1:0] count,

    output logic                              wide_done,
    output logic signed [               63:0] wide_mean,
    output logic                              narrow_done,
    output logic signed [NCO_W+ACC_SYM_W-1:0] narrow_mean
);

  itc_sfd_div #(
      .NUM_W  (64),
      .COUNT_W(ACC_SYM_W)
  ) u_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .sum  (wide_sum),
      .count(count),
      .done (wide_done),
      .mean (wide_mean)
  );

  itc_sfd_div #(
      .NUM_W  (NCO_W + ACC_SYM_W),
      .COUNT_W(ACC_SYM_W)
  ) u_narrow (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .sum  (narrow_sum),
      .count(count),
      .done (narrow_done),
      .mean (narrow_mean)
  );

endmodule
