module itc_ram_sp #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // macros are used only in the ASAP7 build, so that simulation and lint need no models
`ifdef ITC_ASAP7_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_BITS_MAX;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef ITC_ASAP7_MACROS
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_ADDR_W = 7;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_WIDTH-1:0]                       wdata_wide;
    logic [            ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_row;
    logic [           ROW_W-1:0]                       row;
    logic [           ROW_W-1:0]                       row_q;
    logic [    MACRO_ADDR_W-1:0]                       macro_addr;

    assign wdata_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

    if (ROWS > 1) begin : g_rows
      assign row        = addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
    end else begin : g_row
      assign row        = '0;
      assign macro_addr = MACRO_ADDR_W'(addr);
    end

    // read row follows the macro output register
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        fakeram7_128x64 u_macro (
            .clk   (clk),
            .ce_in (en && row == ROW_W'(r)),
            .we_in (we),
            .addr_in(macro_addr),
            .wd_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata = rdata_row[row_q][WIDTH-1:0];
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
