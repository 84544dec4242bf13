module itc_cir_bank
  import itc_pkg::*;
(
    input  logic                       clk,
    input  logic                       en,
    input  logic                       we,
    input  logic      [CIR_ADDR_W-1:0] addr,
    input  cir_word_t                  wdata,
    output cir_word_t                  rdata
);

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACROS = $bits(cir_word_t) / MACRO_W;

  logic [MACROS-1:0][MACRO_W-1:0] wdata_slices;
  logic [MACROS-1:0][MACRO_W-1:0] rdata_slices;

  assign wdata_slices = wdata;
  assign rdata        = rdata_slices;

  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    itc_ram_sp #(
        .DEPTH(CIR_WORDS),
        .WIDTH(MACRO_W)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata_slices[m]),
        .rdata(rdata_slices[m])
    );
  end

endmodule
