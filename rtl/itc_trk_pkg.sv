package itc_trk_pkg;
  import itc_pkg::*;

  // trk_acq_stream follows rxin_trk_stream by this many cycles
  localparam int unsigned STREAM_LATENCY = 8;

  localparam logic signed [RATE_W-1:0] RATE_LIMIT = RATE_W'(1) <<< 20;
  // below a quarter sample, so theta stays inside the Farrow reach between updates
  localparam logic signed [RATE_W-1:0] STEP_LIMIT = (RATE_W'(1) <<< 30) - RATE_W'(1);
  localparam int unsigned ERROR_W = 13;
  localparam logic signed [ERROR_W-1:0] ERROR_LIMIT = ERROR_W'(4095);
  localparam int unsigned GAIN_SHIFT_W = 5;
  localparam int unsigned SEED_PRODUCTS = 4;

  // paired lags of one symbol
  typedef struct packed {
    logic  valid;
    logic  carrier;
    logic  negate;
    logic  dll;
    corr_t early;
    corr_t prompt;
    corr_t late;
    corr_t previous;
  } trk_event_t;

endpackage
