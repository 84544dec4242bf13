module itc_dem
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // the receive configuration and the results carry fields of other units
    input rx_cfg_t     ctl_rx_cfg,
    input cmd_t        ctl_rx_cmd,
    input trk_stream_t trk_dem_stream,
    input sfd_result_t sfd_dem_result,
    input fpd_result_t fpd_dem_result,
    input fpd_chan_t   fpd_dem_chan,
    /* verilator lint_on UNUSEDSIGNAL */

    output dem_byte_t   dem_ctl_byte,
    output dem_result_t dem_ctl_result
);

  localparam int unsigned WINDOW_SHIFT_W = 5;
  localparam int unsigned TAP_KEEP_BITS = DEM_TAP_W - 1;
  localparam int unsigned PRODUCT_W = SYM_W + CODE_LEN_W;
  localparam int unsigned NEAR_W = OFFSET_W + 2;
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_RESIDUE = 32'hDEBB_20E3;
  localparam logic signed [DEM_TAP_W-1:0] TAP_HIGH = DEM_TAP_W'((1 << TAP_KEEP_BITS) - 1);
  localparam logic signed [DEM_TAP_W-1:0] TAP_LOW = -TAP_HIGH - 1'b1;

  logic clear;
  logic active;
  logic armed;

  logic [PAY_STEP_W-1:0] symbols;

  logic signed [OFFSET_W-1:0] fp_offset;
  logic [WINDOW_SHIFT_W-1:0] window_shift;
  logic [CHAN_LEN_W-1:0] tap_count;
  dem_tap_t [CHAN_TAPS-1:0] window;

  logic arm_request;
  logic arm_s1;
  logic arm_s2;
  logic arm_s3;
  logic [PRODUCT_W-1:0] marker_product_s1;
  logic signed [NEAR_W-1:0] near_s1;
  logic [DEM_POS_W-1:0] far_s2;
  logic signed [NEAR_W-1:0] near_s2;
  logic [DEM_POS_W-1:0] arm_end_s3;

  dem_pair_t comb_soft_pair;
  dem_soft_t soft_vit_pair;

  logic vit_byte_valid;
  logic [7:0] vit_byte_index;
  logic [7:0] vit_byte_data;
  logic vit_byte_last;

  logic [CRC_W-1:0] crc;
  logic last_seen;

  assign clear   = ctl_rx_cmd.start || ctl_rx_cmd.abort;
  assign symbols = PAY_STEP_W'({8'(ctl_rx_cfg.pay.bytes) + 8'd4, 3'b000}) + PAY_STEP_W'(6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (ctl_rx_cmd.abort) begin
      active <= 1'b0;
    end else if (ctl_rx_cmd.start) begin
      active <= 1'b1;
    end else if (last_seen) begin
      active <= 1'b0;
    end
  end

  // window first path and scaling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_offset    <= '0;
      window_shift <= '0;
    end else if (clear) begin
      fp_offset    <= '0;
      window_shift <= '0;
    end else if (fpd_dem_result.valid) begin
      fp_offset    <= fpd_dem_result.fp_offset;
      window_shift <= tap_shift(fpd_dem_result.peak_mag);
    end
  end

  // channel window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_count <= '0;
      window    <= '0;
    end else if (clear) begin
      tap_count <= '0;
      window    <= '0;
    end else if (fpd_dem_chan.valid && tap_count != CHAN_LEN_W'(CHAN_TAPS)) begin
      tap_count           <= tap_count + 1'b1;
      window[tap_count].i <= scaled_tap(fpd_dem_chan.val.i, window_shift);
      window[tap_count].q <= scaled_tap(fpd_dem_chan.val.q, window_shift);
    end
  end

  // end of the first half
  assign arm_request = active && !armed && sfd_dem_result.valid && !sfd_dem_result.cir_short
      && ctl_rx_cfg.pay.sym_ns != '0 && ctl_rx_cfg.fpd.chan_window != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed  <= 1'b0;
      arm_s1 <= 1'b0;
      arm_s2 <= 1'b0;
      arm_s3 <= 1'b0;
    end else if (clear) begin
      armed  <= 1'b0;
      arm_s1 <= 1'b0;
      arm_s2 <= 1'b0;
      arm_s3 <= 1'b0;
    end else begin
      if (arm_request) begin
        armed <= 1'b1;
      end
      arm_s1 <= arm_request;
      arm_s2 <= arm_s1;
      arm_s3 <= arm_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_request) begin
      marker_product_s1 <= PRODUCT_W'(sfd_dem_result.marker_sym) * PRODUCT_W'(ctl_rx_cfg.code.len);
      near_s1 <= NEAR_W'(ctl_rx_cfg.cir.peak_tap) + NEAR_W'(fp_offset)
          + NEAR_W'({ctl_rx_cfg.pay.burst, 3'b000}) - NEAR_W'(CHIP_NS + CHAN_LEAD);
    end
    if (arm_s1) begin
      far_s2  <= DEM_POS_W'({marker_product_s1, 3'b000}) + DEM_POS_W'(ctl_rx_cfg.pay.gap_ns);
      near_s2 <= near_s1;
    end
    if (arm_s2) begin
      arm_end_s3 <= far_s2 + DEM_POS_W'(near_s2);
    end
  end

  itc_dem_comb u_comb (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .active        (active),
      .code_len      (ctl_rx_cfg.code.len),
      .burst         (ctl_rx_cfg.pay.burst),
      .burst_code    (ctl_rx_cfg.pay.burst_code),
      .chan_window   (ctl_rx_cfg.fpd.chan_window),
      .sym_ns        (ctl_rx_cfg.pay.sym_ns),
      .symbols       (symbols),
      .window        (window),
      .trk_dem_stream(trk_dem_stream),
      .arm           (arm_s3),
      .arm_end       (arm_end_s3),
      .comb_soft_pair(comb_soft_pair)
  );

  itc_dem_soft u_soft (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .comb_soft_pair(comb_soft_pair),
      .soft_vit_pair (soft_vit_pair)
  );

  itc_dem_vit u_vit (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .symbols       (symbols),
      .bytes         (ctl_rx_cfg.pay.bytes),
      .soft_vit_pair (soft_vit_pair),
      .vit_byte_valid(vit_byte_valid),
      .vit_byte_index(vit_byte_index),
      .vit_byte_data (vit_byte_data),
      .vit_byte_last (vit_byte_last)
  );

  // bytes and crc
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc            <= '1;
      last_seen      <= 1'b0;
      dem_ctl_byte   <= '0;
      dem_ctl_result <= '0;
    end else if (clear) begin
      crc            <= '1;
      last_seen      <= 1'b0;
      dem_ctl_byte   <= '0;
      dem_ctl_result <= '0;
    end else begin
      dem_ctl_byte.valid <= vit_byte_valid && vit_byte_index < 8'(ctl_rx_cfg.pay.bytes);
      if (vit_byte_valid) begin
        crc                <= crc_byte(crc, vit_byte_data);
        dem_ctl_byte.index <= vit_byte_index[PAY_BYTES_W-1:0];
        dem_ctl_byte.data  <= vit_byte_data;
      end
      last_seen <= vit_byte_valid && vit_byte_last;
      dem_ctl_result.valid <= last_seen;
      if (last_seen) begin
        dem_ctl_result.crc_ok <= crc == CRC_RESIDUE;
        dem_ctl_result.bytes  <= ctl_rx_cfg.pay.bytes;
      end
    end
  end

  function automatic logic [WINDOW_SHIFT_W-1:0] tap_shift(input logic [MAG_W-1:0] value);
    logic [WINDOW_SHIFT_W-1:0] length;
    length = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (value[b]) begin
        length = WINDOW_SHIFT_W'(b + 1);
      end
    end
    return length > WINDOW_SHIFT_W'(TAP_KEEP_BITS) ? length - WINDOW_SHIFT_W'(TAP_KEEP_BITS) : '0;
  endfunction

  function automatic logic signed [DEM_TAP_W-1:0] scaled_tap(
      input logic signed [CIR_W-1:0] value, input logic [WINDOW_SHIFT_W-1:0] shift);
    logic signed [CIR_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > CIR_W'(TAP_HIGH)) begin
      return TAP_HIGH;
    end
    if (shifted < CIR_W'(TAP_LOW)) begin
      return TAP_LOW;
    end
    return DEM_TAP_W'(shifted);
  endfunction

  function automatic logic [CRC_W-1:0] crc_byte(input logic [CRC_W-1:0] value,
                                                input logic [7:0] data);
    logic [CRC_W-1:0] next;
    next = value ^ CRC_W'(data);
    for (int b = 0; b < 8; b++) begin
      next = next[0] ? (next >> 1) ^ CRC_POLY : next >> 1;
    end
    return next;
  endfunction

endmodule
