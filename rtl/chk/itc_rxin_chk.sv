module itc_rxin_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */

    input rx_cfg_t ctl_rx_cfg,
    input cmd_t    ctl_rx_cmd,

    input logic [GAIN_W-1:0] agc_gain,
    input logic              agc_gain_update,

    input trk_nco_t trk_rxin_nco,
    input logic     cir_rxin_lock,

    input rxin_stream_t rxin_trk_stream,
    input rxin_status_t rxin_ctl_status,
    input logic         rxin_ctl_gap,

    input logic                     running,
    input logic                     hold_s0,
    input logic signed [ADC_W+15:0] dc_i,
    input logic signed [ADC_W+15:0] dc_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned OUTPUT_LATENCY = 6;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned SETTLE_HELD = 5;
  localparam int unsigned DC_W = ADC_W + 16;
  localparam logic signed [DC_W-1:0] DC_LOW = $signed({1'b1, (DC_W - 1)'(0)});
  localparam logic signed [DC_W-1:0] DC_HIGH = $signed(DC_W'((2 ** (ADC_W - 1) - 1) << 16));

  logic               gap_count;
  logic               check_enable;
  logic [        3:0] reset_age;

  logic               boundary;
  logic [EPOCH_W-1:0] epoch;
  logic [EPOCH_W-1:0] epoch_pipe   [OUTPUT_LATENCY];

  // assertions start once the history of $past is defined
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_age <= '0;
    end else if (reset_age != 4'hf) begin
      reset_age <= reset_age + 1'b1;
    end
  end

  assign check_enable = rst_n && reset_age > 4'(OUTPUT_LATENCY + 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_count <= 1'b0;
    end else if (ctl_rx_cmd.start || rxin_ctl_gap) begin
      gap_count <= rxin_ctl_gap;
    end
  end

  // operation epoch, a new one at every start or abort
  // the samples ingested in a start cycle already belong to the new epoch
  assign boundary = ctl_rx_cmd.start || ctl_rx_cmd.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (boundary) begin
      epoch <= epoch + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < OUTPUT_LATENCY; k++) begin
        epoch_pipe[k] <= '0;
      end
    end else begin
      epoch_pipe[0] <= epoch + EPOCH_W'(boundary);
      for (int k = 1; k < OUTPUT_LATENCY; k++) begin
        epoch_pipe[k] <= epoch_pipe[k-1];
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!check_enable);

  // gain code and handshake
  a_update_pulse :
  assert property (agc_gain_update |=> !agc_gain_update || $past(ctl_rx_cmd.start));

  a_gain_needs_update :
  assert property (!$stable(agc_gain) |-> agc_gain_update);

  a_update_cause :
  assert property (agc_gain_update && !$past(
      ctl_rx_cmd.start
  ) |-> $past(
      running
  ) && !$past(
      cir_rxin_lock
  ));

  a_step_size :
  assert property (agc_gain_update && !$past(
      ctl_rx_cmd.start
  ) |-> agc_gain == $past(
      agc_gain
  ) + 1'b1 || agc_gain == $past(
      agc_gain
  ) - 1'b1);

  a_start_gain :
  assert property ($past(
      ctl_rx_cmd.start && !ctl_rx_cmd.abort
  ) && !ctl_rx_cmd.abort |-> agc_gain_update && agc_gain == $past(
      ctl_rx_cfg.rxin.gain_init
  ));

  // a receive runs from its start pulse to the cycle before its abort
  a_update_in_receive :
  assert property (agc_gain_update |-> running && !ctl_rx_cmd.abort);

  // the settle level seen up to the third cycle after a pulse still shows the port before it
  a_settle_held :
  assert property (agc_gain_update |-> (hold_s0 || !running) [* SETTLE_HELD]);

  // adc gap
  a_gap_pulse :
  assert property (rxin_ctl_gap |=> !rxin_ctl_gap);

  a_gap_once :
  assert property (rxin_ctl_gap && gap_count |-> $past(ctl_rx_cmd.start));

  a_gap_flag :
  assert property (rxin_ctl_gap |-> rxin_ctl_status.adc_gap);

  // stream
  a_idle_stream :
  assert property (rxin_trk_stream.valid |-> $past(ctl_rx_cmd.start || running, OUTPUT_LATENCY));

  a_no_earlier_operation :
  assert property (rxin_trk_stream.valid |-> epoch_pipe[OUTPUT_LATENCY-1] == epoch);

  a_phase_step :
  assert property (rxin_trk_stream.valid && $past(
      rxin_trk_stream.valid
  ) && !$past(
      trk_rxin_nco.valid, OUTPUT_LATENCY + 1
  ) |-> rxin_trk_stream.nco_phase == $past(
      rxin_trk_stream.nco_phase
  ) + 3 * ctl_rx_cfg.rxin.nco_freq);

  a_unwrapped_step :
  assert property (rxin_trk_stream.valid && $past(
      rxin_trk_stream.valid
  ) |-> {rxin_trk_stream.nco_turns, rxin_trk_stream.nco_phase} == {$past(
      rxin_trk_stream.nco_turns
  ), $past(
      rxin_trk_stream.nco_phase
  )} + (NCO_TURN_W + NCO_W)'(3 * $signed(
      {{2{$past(rxin_trk_stream.nco_freq[NCO_W-1])}}, $past(rxin_trk_stream.nco_freq)}
  )));

  a_word_in_stream :
  assert property (rxin_trk_stream.valid && !$past(
      trk_rxin_nco.valid, OUTPUT_LATENCY
  ) |-> rxin_trk_stream.nco_freq == ctl_rx_cfg.rxin.nco_freq);

  // dc estimates
  a_dc_range :
  assert property (dc_i >= DC_LOW && dc_i <= DC_HIGH && dc_q >= DC_LOW && dc_q <= DC_HIGH);

  a_dc_frozen :
  assert property (cir_rxin_lock && $past(
      cir_rxin_lock
  ) && !$past(
      ctl_rx_cmd.start
  ) |-> $stable(
      dc_i
  ) && $stable(
      dc_q
  ));

  // saturation count
  a_sat_count_grows :
  assert property (running && !$past(
      ctl_rx_cmd.start
  ) |-> rxin_ctl_status.sat_count >= $past(
      rxin_ctl_status.sat_count
  ));

  c_gain_step :
  cover property (agc_gain_update && !$past(ctl_rx_cmd.start));

  c_gap :
  cover property (rxin_ctl_gap);

endmodule

bind itc_rxin itc_rxin_chk u_itc_rxin_chk (.*);
