module itc_trk_loops
  import itc_pkg::*;
  import itc_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    /* verilator lint_off UNUSEDSIGNAL */
    // code length, peak tap, sequence length, nco word and loop fields only
    input rx_cfg_t       ctl_rx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input acq_stream_t   acq_trk_stream,
    input sfd_decision_t sfd_trk_decision,
    input logic          sfd_trk_match,

    output logic                     loop_load,
    output logic                     loop_load_seed,
    output logic signed [RATE_W-1:0] loop_rate,
    output logic signed [RATE_W-1:0] loop_step,
    output trk_nco_t                 trk_rxin_nco,
    output trk_result_t              trk_ctl_result
);

  localparam int unsigned ALIGN_STAGES = 9;
  localparam int unsigned SUM_W = RATE_W + 1;

  tap_t                         symbol_len;
  logic                         carrier_on;
  logic                         dll_on;
  trk_event_t                   lags_event_s1;

  logic                         dll_valid_s7;
  logic signed [    RATE_W-1:0] dll_step_s7;
  logic signed [    RATE_W-1:0] dll_rate;
  logic        [ALIGN_STAGES:1] dll_done;

  logic                         carrier_seeded;
  logic                         carrier_gear;
  logic        [     NCO_W-1:0] carrier_freq;
  logic                         carrier_valid_s16;
  logic                         carrier_seed_s16;
  logic signed [    RATE_W-1:0] carrier_rate;

  logic signed [     SUM_W-1:0] rate_sum;
  logic                         update_s17;
  logic                         seed_s17;
  logic                         carrier_s17;
  logic                         carrier_s18;
  logic signed [    RATE_W-1:0] rate_s17;
  logic signed [    RATE_W-1:0] step_s17;
  logic                         nco_valid;
  logic        [     NCO_W-1:0] nco_freq;

  assign symbol_len = tap_t'(ctl_rx_cfg.code.len) << $clog2(CHIP_NS);
  assign carrier_on = ctl_rx_cfg.trk.carrier_shift != '0;
  assign dll_on     = ctl_rx_cfg.trk.dll_prop_shift != '0 || ctl_rx_cfg.trk.dll_rate_shift != '0;

  // lag and decision pairing
  itc_trk_lags u_lags (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .peak_tap        (ctl_rx_cfg.cir.peak_tap),
      .symbol_len      (symbol_len),
      .sts_blocks      (ctl_rx_cfg.sts.blocks),
      .carrier_on      (carrier_on),
      .dll_on          (dll_on),
      .carrier_seeded  (carrier_seeded),
      .carrier_gear    (carrier_gear),
      .acq_trk_stream  (acq_trk_stream),
      .sfd_trk_decision(sfd_trk_decision),
      .sfd_trk_match   (sfd_trk_match),
      .lags_event_s1   (lags_event_s1)
  );

  // delay-lock loop
  itc_trk_dll u_dll (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .prop_shift  (ctl_rx_cfg.trk.dll_prop_shift),
      .rate_shift  (ctl_rx_cfg.trk.dll_rate_shift),
      .event_valid (lags_event_s1.valid && lags_event_s1.dll),
      .event_early (lags_event_s1.early),
      .event_prompt(lags_event_s1.prompt),
      .event_late  (lags_event_s1.late),
      .dll_valid_s7(dll_valid_s7),
      .dll_step_s7 (dll_step_s7),
      .dll_rate    (dll_rate)
  );

  // carrier loop
  itc_trk_carrier u_carrier (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .code_len         (ctl_rx_cfg.code.len),
      .nco_freq         (ctl_rx_cfg.rxin.nco_freq),
      .gain_shift       (ctl_rx_cfg.trk.carrier_shift),
      .rate_ratio       (ctl_rx_cfg.trk.rate_ratio),
      .event_valid      (lags_event_s1.valid && lags_event_s1.carrier),
      .event_negate     (lags_event_s1.negate),
      .event_prompt     (lags_event_s1.prompt),
      .event_previous   (lags_event_s1.previous),
      .carrier_seeded   (carrier_seeded),
      .carrier_gear     (carrier_gear),
      .carrier_freq     (carrier_freq),
      .carrier_valid_s16(carrier_valid_s16),
      .carrier_seed_s16 (carrier_seed_s16),
      .carrier_rate     (carrier_rate)
  );

  // dll result held until the carrier rate of the same symbol is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dll_done <= '0;
    end else if (clear) begin
      dll_done <= '0;
    end else if (dll_valid_s7 || dll_done != '0) begin
      dll_done <= {dll_done[ALIGN_STAGES-1:1], dll_valid_s7};
    end
  end

  // total rate and step
  assign rate_sum = SUM_W'(carrier_rate) + SUM_W'(dll_rate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s17  <= 1'b0;
      seed_s17    <= 1'b0;
      carrier_s17 <= 1'b0;
      carrier_s18 <= 1'b0;
      loop_load   <= 1'b0;
      loop_load_seed <= 1'b0;
    end else if (clear) begin
      update_s17  <= 1'b0;
      seed_s17    <= 1'b0;
      carrier_s17 <= 1'b0;
      carrier_s18 <= 1'b0;
      loop_load   <= 1'b0;
      loop_load_seed <= 1'b0;
    end else begin
      update_s17     <= carrier_valid_s16 || dll_done[ALIGN_STAGES];
      seed_s17       <= carrier_valid_s16 && carrier_seed_s16;
      carrier_s17    <= carrier_valid_s16;
      carrier_s18    <= carrier_s17;
      loop_load      <= update_s17;
      loop_load_seed <= seed_s17;
    end
  end

  always_ff @(posedge clk) begin
    if (carrier_valid_s16 || dll_done[ALIGN_STAGES]) begin
      rate_s17 <= rate_sum > SUM_W'(RATE_LIMIT) ? RATE_LIMIT
          : rate_sum < -SUM_W'(RATE_LIMIT) ? -RATE_LIMIT : RATE_W'(rate_sum);
      step_s17 <= dll_done[ALIGN_STAGES] ? dll_step_s7 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s17) begin
      loop_rate <= rate_s17;
      loop_step <= step_s17;
    end
  end

  // nco word and clock offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid      <= 1'b0;
      nco_freq       <= '0;
      trk_ctl_result <= '0;
    end else if (clear) begin
      nco_valid      <= 1'b0;
      nco_freq       <= '0;
      trk_ctl_result <= '0;
    end else if (loop_load) begin
      trk_ctl_result.clock_offset <= loop_rate;
      if (carrier_s18) begin
        nco_valid <= 1'b1;
        nco_freq  <= carrier_freq;
      end
    end
  end

  // a restart must not derotate its first samples with the word of the previous frame
  assign trk_rxin_nco.valid = nco_valid && !clear;
  assign trk_rxin_nco.freq  = nco_freq;

endmodule
