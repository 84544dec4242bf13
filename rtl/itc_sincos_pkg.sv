package itc_sincos_pkg;
  import itc_rxin_sin_pkg::*;

  localparam int unsigned SINCOS_W = SIN_VALUE_W + 1;
  localparam int unsigned SINCOS_QUADRANT_W = 2;
  localparam int unsigned SINCOS_OFFSET_W = SIN_INDEX_W - SINCOS_QUADRANT_W;

  typedef logic signed [SINCOS_W-1:0] sincos_t;

  function automatic sincos_t sincos_quarter(input logic [SINCOS_OFFSET_W:0] offset);
    return SINCOS_W'(sin_quarter(offset));
  endfunction

  // full wave from the quarter table, the top two index bits giving the quadrant
  function automatic sincos_t sincos_cos(input logic [SIN_INDEX_W-1:0] index);
    logic [SINCOS_OFFSET_W:0] offset;
    logic [SINCOS_OFFSET_W:0] complement;
    offset     = {1'b0, index[SINCOS_OFFSET_W-1:0]};
    complement = (SINCOS_OFFSET_W + 1)'(SIN_QUARTER) - offset;
    unique case (index[SIN_INDEX_W-1-:SINCOS_QUADRANT_W])
      2'd0: return sincos_quarter(complement);
      2'd1: return -sincos_quarter(offset);
      2'd2: return -sincos_quarter(complement);
      default: return sincos_quarter(offset);
    endcase
  endfunction

  function automatic sincos_t sincos_sin(input logic [SIN_INDEX_W-1:0] index);
    logic [SINCOS_OFFSET_W:0] offset;
    logic [SINCOS_OFFSET_W:0] complement;
    offset     = {1'b0, index[SINCOS_OFFSET_W-1:0]};
    complement = (SINCOS_OFFSET_W + 1)'(SIN_QUARTER) - offset;
    unique case (index[SIN_INDEX_W-1-:SINCOS_QUADRANT_W])
      2'd0: return sincos_quarter(offset);
      2'd1: return sincos_quarter(complement);
      2'd2: return -sincos_quarter(offset);
      default: return -sincos_quarter(complement);
    endcase
  endfunction

endpackage
