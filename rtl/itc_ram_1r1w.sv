module itc_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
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
    logic [           ROW_W-1:0]                       read_row;
    logic [           ROW_W-1:0]                       read_row_q;
    logic [           ROW_W-1:0]                       write_row;
    logic [    MACRO_ADDR_W-1:0]                       read_addr;
    logic [    MACRO_ADDR_W-1:0]                       write_addr;

    assign wdata_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

    if (ROWS > 1) begin : g_rows
      assign read_row   = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row  = waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_addr  = raddr[MACRO_ADDR_W-1:0];
      assign write_addr = waddr[MACRO_ADDR_W-1:0];
    end else begin : g_row
      assign read_row   = '0;
      assign write_row  = '0;
      assign read_addr  = MACRO_ADDR_W'(raddr);
      assign write_addr = MACRO_ADDR_W'(waddr);
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    // enables are taken as active high and the write mask is unused
    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (re && read_row == ROW_W'(r)),
            .raddr_in (read_addr),
            .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (we && write_row == ROW_W'(r)),
            .waddr_in (write_addr),
            .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    assign rdata = rdata_row[read_row_q][WIDTH-1:0];
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    // a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
