module itc_dem_unit_tb
  import itc_pkg::*;
#(
    parameter int DEPTH_LOG2 = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                load_request,
    input logic                go_request,
    input logic                start_request,
    input logic [DEPTH_LOG2:0] length,

    input logic [ CODE_LEN_W-1:0] code_len,
    input tap_t                   peak_tap,
    input logic [ CHAN_LEN_W-1:0] chan_window,
    input logic [  PAY_SYM_W-1:0] sym_ns,
    input logic [    BURST_W-1:0] burst,
    input logic [PAY_BYTES_W-1:0] bytes,
    input logic [  BURST_MAX-1:0] burst_code,
    input logic [  PAY_GAP_W-1:0] gap_ns,
    input sym_t                   marker_sym,
    input logic                   cir_short,
    input logic [   OFFSET_W-1:0] fp_offset,
    input logic [      MAG_W-1:0] peak_mag,

    output logic        [DEPTH_LOG2:0] row,
    output logic                       playing,
    output dem_byte_t                  dem_ctl_byte,
    output dem_result_t                dem_ctl_result,
    output dem_soft_t                  soft_pair,
    output dem_pair_t                  half_pair
);

  localparam int unsigned EVENT_BITS = 4;
  localparam int unsigned ROW_W = EVENT_BITS + LANES * (1 + 2 * CORR_IN_W);

  logic [ROW_W-1:0] memory[2**DEPTH_LOG2];
  cir_val_t taps[CHAN_TAPS];
  logic [ROW_W-1:0] word;
  logic [CHAN_LEN_W-1:0] tap_index;
  logic unframed;

  rx_cfg_t ctl_rx_cfg;
  cmd_t ctl_rx_cmd;
  trk_stream_t trk_dem_stream;
  sfd_result_t sfd_dem_result;
  fpd_result_t fpd_dem_result;
  fpd_chan_t fpd_dem_chan;

  initial begin
    playing   = 1'b0;
    row       = '0;
    tap_index = '0;
    unframed  = 1'b0;
  end

  // stimulus files come from the case, written before load_request
  always @(posedge clk) begin
    if (load_request) begin
      $readmemh("stream.hex", memory);
      $readmemh("taps.hex", taps);
    end
  end

  always_ff @(posedge clk) begin
    if (go_request) begin
      playing <= 1'b1;
      row     <= '0;
    end else if (playing) begin
      if (row == length - 1'b1) begin
        playing <= 1'b0;
      end
      row <= row + 1'b1;
    end
    // the old stream and its results stop from the cycle after a start until row 0, as the tracking
    // and the units before itc_dem give them
    if (start_request) begin
      unframed <= 1'b1;
    end else if (go_request) begin
      unframed <= 1'b0;
    end
    if (go_request) begin
      tap_index <= '0;
    end else if (fpd_dem_chan.valid) begin
      tap_index <= tap_index + 1'b1;
    end
  end

  assign word = playing && !unframed ? memory[row[DEPTH_LOG2-1:0]] : '0;

  always_comb begin
    ctl_rx_cfg                 = '0;
    ctl_rx_cfg.code.len        = code_len;
    ctl_rx_cfg.cir.peak_tap    = peak_tap;
    ctl_rx_cfg.fpd.chan_window = chan_window;
    ctl_rx_cfg.pay.sym_ns      = sym_ns;
    ctl_rx_cfg.pay.burst       = burst;
    ctl_rx_cfg.pay.bytes       = bytes;
    ctl_rx_cfg.pay.burst_code  = burst_code;
    ctl_rx_cfg.pay.gap_ns      = gap_ns;

    ctl_rx_cmd                 = '0;
    ctl_rx_cmd.start           = start_request;

    trk_dem_stream             = '0;
    trk_dem_stream.valid       = playing;
    trk_dem_stream.framed      = playing && !unframed;
    for (int k = 0; k < LANES; k++) begin
      trk_dem_stream.lane[k].use_lag   = 1'b1;
      trk_dem_stream.lane[k].sym_start = word[k*(1+2*CORR_IN_W)+2*CORR_IN_W];
      trk_dem_stream.lane[k].smp.i     = word[k*(1+2*CORR_IN_W)+CORR_IN_W+:CORR_IN_W];
      trk_dem_stream.lane[k].smp.q     = word[k*(1+2*CORR_IN_W)+:CORR_IN_W];
    end

    sfd_dem_result            = '0;
    sfd_dem_result.valid      = word[ROW_W-4];
    sfd_dem_result.cir_short  = cir_short;
    sfd_dem_result.marker_sym = marker_sym;

    fpd_dem_result            = '0;
    fpd_dem_result.valid      = word[ROW_W-3];
    fpd_dem_result.fp_offset  = fp_offset;
    fpd_dem_result.peak_mag   = peak_mag;

    fpd_dem_chan.valid        = word[ROW_W-2];
    fpd_dem_chan.last         = word[ROW_W-1];
    fpd_dem_chan.val          = taps[tap_index];
  end

  itc_dem u_dem (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_rx_cfg    (ctl_rx_cfg),
      .ctl_rx_cmd    (ctl_rx_cmd),
      .trk_dem_stream(trk_dem_stream),
      .sfd_dem_result(sfd_dem_result),
      .fpd_dem_result(fpd_dem_result),
      .fpd_dem_chan  (fpd_dem_chan),
      .dem_ctl_byte  (dem_ctl_byte),
      .dem_ctl_result(dem_ctl_result)
  );

  assign soft_pair = u_dem.soft_vit_pair;
  assign half_pair = u_dem.comb_soft_pair;

endmodule
