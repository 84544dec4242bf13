module itc_trk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // shared configuration and command structs; the decisions weight the loop updates
    input rx_cfg_t       ctl_rx_cfg,
    input cmd_t          ctl_rx_cmd,
    input sfd_decision_t sfd_trk_decision,
    input logic          sfd_trk_match,
    /* verilator lint_on UNUSEDSIGNAL */

    input rxin_stream_t rxin_trk_stream,
    input acq_detect_t  acq_trk_detect,
    input acq_stream_t  acq_trk_stream,

    output trk_stream_t trk_acq_stream,
    output trk_sym_t    trk_sfd_sym,
    output trk_nco_t    trk_rxin_nco,
    output trk_result_t trk_ctl_result
);

  localparam logic signed [RXS_W-1:0] CORR_MAX = RXS_W'((1 << (CORR_IN_W - 1)) - 1);
  localparam logic signed [RXS_W-1:0] CORR_MIN = -RXS_W'(1 << (CORR_IN_W - 1));

  logic                   rx_start;
  logic                   rx_abort;
  logic                   running;
  logic                   frame_s0;

  logic                   frame_start;
  logic      [LANE_W-1:0] frame_lane;
  sym_t                   frame_sym;
  logic                   frame_framed;
  logic                   frame_seeded;

  logic      [ NCO_W-1:0] nco_freq;
  logic      [ NCO_W-1:0] lane_phase_offset;
  trk_lane_t [ LANES-1:0] lane_s0;

  logic                   valid_s1;
  logic                   framed_s1;
  logic                   seeded_s1;
  logic                   record_s1;
  logic                   hold_s1;
  tb_t                    tag_s1;
  trk_lane_t [ LANES-1:0] lane_s1;
  sym_t                   sym_s1;
  tb_t                    start_time_s1;
  logic      [ NCO_W-1:0] start_phase_s1;

  assign rx_start = ctl_rx_cmd.start && !ctl_rx_cmd.abort;
  assign rx_abort = ctl_rx_cmd.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (rx_start || rx_abort) begin
      running <= rx_start;
    end
  end

  assign frame_s0 = rx_start || (running && !rx_abort);

  // symbol framing
  itc_trk_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (rx_start),
      .abort         (rx_abort),
      .code_len      (ctl_rx_cfg.code.len),
      .peak_tap      (ctl_rx_cfg.cir.peak_tap),
      .acq_trk_detect(acq_trk_detect),
      .tag_in        (rxin_trk_stream.tag),
      .acq_trk_stream(acq_trk_stream),
      .frame_start   (frame_start),
      .frame_lane    (frame_lane),
      .frame_sym     (frame_sym),
      .frame_framed  (frame_framed),
      .frame_seeded  (frame_seeded)
  );

  // correlator input and lane labels
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_s0[k].use_lag   = 1'b1;
      lane_s0[k].sym_start = frame_start && frame_lane == LANE_W'(k);
      lane_s0[k].smp.i     = saturate(rxin_trk_stream.smp[k].i);
      lane_s0[k].smp.q     = saturate(rxin_trk_stream.smp[k].q);
    end
  end

  function automatic logic signed [CORR_IN_W-1:0] saturate(input logic signed [RXS_W-1:0] x);
    if (x > CORR_MAX) begin
      return CORR_IN_W'(CORR_MAX);
    end else if (x < CORR_MIN) begin
      return CORR_IN_W'(CORR_MIN);
    end
    return CORR_IN_W'(x);
  endfunction

  // nco phase of the tap-0 sample, with the register word until the carrier loop drives it
  assign nco_freq = ctl_rx_cfg.rxin.nco_freq;

  always_comb begin
    unique case (frame_lane)
      LANE_W'(1): lane_phase_offset = nco_freq;
      LANE_W'(2): lane_phase_offset = nco_freq << 1;
      default:    lane_phase_offset = '0;
    endcase
  end

  // output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      framed_s1 <= 1'b0;
      seeded_s1 <= 1'b0;
      record_s1 <= 1'b0;
    end else if (frame_s0 || valid_s1 || framed_s1 || record_s1) begin
      valid_s1  <= frame_s0 && rxin_trk_stream.valid;
      framed_s1 <= frame_s0 && frame_framed;
      seeded_s1 <= frame_s0 && frame_seeded;
      record_s1 <= frame_s0 && frame_start;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_s0) begin
      hold_s1 <= rxin_trk_stream.hold;
      tag_s1  <= rxin_trk_stream.tag;
      lane_s1 <= lane_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_s0 && frame_start) begin
      sym_s1         <= frame_sym;
      start_time_s1  <= rxin_trk_stream.tag + (tb_t'(frame_lane) << UNIT_SHIFT);
      start_phase_s1 <= rxin_trk_stream.nco_phase + lane_phase_offset;
    end
  end

  assign trk_acq_stream.valid   = valid_s1;
  assign trk_acq_stream.hold    = hold_s1;
  assign trk_acq_stream.framed  = framed_s1;
  assign trk_acq_stream.seeded  = seeded_s1;
  assign trk_acq_stream.tag     = tag_s1;
  assign trk_acq_stream.lane    = lane_s1;

  assign trk_sfd_sym.valid      = record_s1;
  assign trk_sfd_sym.sym        = sym_s1;
  assign trk_sfd_sym.start_time = start_time_s1;
  assign trk_sfd_sym.mu         = '0;
  assign trk_sfd_sym.rate       = '0;
  assign trk_sfd_sym.nco_phase  = start_phase_s1;
  assign trk_sfd_sym.nco_freq   = nco_freq;

  // loop outputs, idle until the dll and the carrier loop are in place
  assign trk_rxin_nco           = '0;
  assign trk_ctl_result         = '0;

endmodule
