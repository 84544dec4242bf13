module itc_dem_vit_unit_tb
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          clear,
    input logic        [ PAY_STEP_W-1:0] symbols,
    input logic        [PAY_BYTES_W-1:0] bytes,
    input logic                          soft_valid,
    input logic signed [     SOFT_W-1:0] soft_133,
    input logic signed [     SOFT_W-1:0] soft_171,

    output logic       byte_valid,
    output logic [7:0] byte_index,
    output logic [7:0] byte_data,
    output logic       byte_last
);

  dem_soft_t soft_vit_pair;

  assign soft_vit_pair.valid = soft_valid;
  assign soft_vit_pair.s133  = soft_133;
  assign soft_vit_pair.s171  = soft_171;

  itc_dem_vit u_vit (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .symbols       (symbols),
      .bytes         (bytes),
      .soft_vit_pair (soft_vit_pair),
      .vit_byte_valid(byte_valid),
      .vit_byte_index(byte_index),
      .vit_byte_data (byte_data),
      .vit_byte_last (byte_last)
  );

endmodule
