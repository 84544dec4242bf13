module itc_trk_chk
  import itc_pkg::*;
  import itc_trk_pkg::RATE_LIMIT;
  import itc_trk_pkg::STREAM_LATENCY;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */

    input rx_cfg_t      ctl_rx_cfg,
    input cmd_t         ctl_rx_cmd,
    input rxin_stream_t rxin_trk_stream,
    input acq_detect_t  acq_trk_detect,

    input trk_stream_t trk_acq_stream,
    input trk_sym_t    trk_sfd_sym,

    input logic running,
    input logic rx_start,
    input logic rx_clear,

    input logic                       frame_s0,
    input logic                       frame_lead,
    input logic          [LANE_W-1:0] frame_lead_lane,
    input logic                       frame_drop,
    input logic          [LANE_W-1:0] frame_drop_lane,
    input logic                       frame_skip,
    input logic signed   [       1:0] lead_slip,
    input mu_t           [ LANES-1:0] lane_mu,
    input logic signed   [RATE_W-1:0] delay_rate,
    input logic                       loop_load,
    input sfd_decision_t              sfd_decision_taken,
    input logic                       dll_event,
    input logic                       dll_multiplying,
    input logic                       cordic_vector,
    input logic                       cordic_busy,
    input logic                       carrier_update,
    input logic                       carrier_seeded,
    input logic signed   [      63:0] carrier_step,
    input logic          [ NCO_W-1:0] carrier_freq,
    input logic                       carrier_event,
    input logic                       carrier_negate
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned POSITION_W = 32;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned ALIGN_LEAD = 42;
  localparam int unsigned DELTA_RANGE = 2 ** 16 - ALIGN_LEAD;
  localparam mu_t MU_ONE = mu_t'(1) <<< MU_FRAC_W;
  localparam mu_t MU_HALF = mu_t'(1) <<< (MU_FRAC_W - 1);
  localparam mu_t MU_HIGH = mu_t'(7) <<< (MU_FRAC_W - 2);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned GEAR_SHIFT = 3;
  localparam int unsigned GEAR_PRODUCTS = 16;

  logic        [     LANES-1:0] starts;
  logic        [   COUNT_W-1:0] product_count;
  int unsigned                  count_log2;
  int unsigned                  expected_shift;
  logic                         expected_gear;
  logic        [     NCO_W-1:0] expected_freq;
  logic                         start_any;
  logic        [    LANE_W-1:0] start_lane;
  logic        [POSITION_W-1:0] cycle_count;
  logic        [POSITION_W-1:0] last_start;
  logic                         last_start_valid;
  logic        [POSITION_W-1:0] start_position;
  tap_t                         symbol_len;
  logic                         detected;
  logic                         detect_pending;
  tb_t                          base;
  tb_t                          distance;
  logic                         first_start_pending;
  logic                         check_enable;
  logic                         released;
  sym_t                         last_sym;
  logic                         last_sym_valid;
  tb_t                          start_time_now;
  tb_t                          last_start_time;
  tb_t                          earlier_start_time;
  logic        [     LANES-1:0] skips;
  logic        [     LANES-1:0] use_lags;
  logic                         peak_zero;
  logic        [POSITION_W-1:0] spacing;
  logic        [POSITION_W-1:0] lead_position;
  logic        [POSITION_W-1:0] drop_position;
  logic        [           1:0] early_valid;
  logic        [           1:0] drop_valid;
  logic        [POSITION_W-1:0] early_at            [             2];
  logic        [POSITION_W-1:0] drop_at             [             2];
  logic        [           1:0] early_in_symbol;
  logic        [           1:0] dropped_in_symbol;
  logic        [POSITION_W-1:0] last_lead;
  logic                         last_lead_valid;
  logic signed [           1:0] last_slip;
  mu_t                          lead_mu;
  logic                         decision_seen;
  logic        [   EPOCH_W-1:0] epoch;
  logic        [   EPOCH_W-1:0] epoch_pipe          [STREAM_LATENCY];

  assign symbol_len = tap_t'(ctl_rx_cfg.code.len) << $clog2(CHIP_NS);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      starts[k] = trk_acq_stream.lane[k].sym_start;
      skips[k] = trk_acq_stream.lane[k].skip;
      use_lags[k] = trk_acq_stream.lane[k].use_lag;
    end
    start_any  = trk_acq_stream.framed && starts != '0;
    start_lane = starts[1] ? LANE_W'(1) : starts[2] ? LANE_W'(2) : LANE_W'(0);
  end

  assign peak_zero      = ctl_rx_cfg.cir.peak_tap == '0;
  assign start_position = LANES * cycle_count + POSITION_W'(start_lane);
  assign spacing        = start_position - last_start;

  // v + s at the lead sample, where a late slip has not yet moved theta
  assign lead_mu        = lane_mu[frame_lead_lane] - (lead_slip < 0 ? MU_ONE : '0);

  // lead samples and dropped lags, placed where they will leave on the output stream
  assign lead_position  = LANES * (cycle_count + STREAM_LATENCY) + POSITION_W'(frame_lead_lane);
  assign drop_position  = LANES * (cycle_count + STREAM_LATENCY) + POSITION_W'(frame_drop_lane);

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      early_in_symbol[e] = early_valid[e] && (peak_zero ? early_at[e] == start_position
          : early_at[e] >= last_start && early_at[e] < start_position);
      dropped_in_symbol[e] = drop_valid[e] && drop_at[e] >= last_start
          && drop_at[e] < start_position;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_valid     <= '0;
      drop_valid      <= '0;
      early_at        <= '{default: '0};
      drop_at         <= '{default: '0};
      last_lead       <= '0;
      last_lead_valid <= 1'b0;
      last_slip       <= '0;
      decision_seen   <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      early_valid     <= '0;
      drop_valid      <= '0;
      last_lead_valid <= 1'b0;
      decision_seen   <= 1'b0;
    end else begin
      if (frame_s0 && frame_lead && lead_slip > 0) begin
        early_at    <= '{lead_position, early_at[0]};
        early_valid <= {early_valid[0], 1'b1};
      end
      if (frame_s0 && frame_drop) begin
        drop_at    <= '{drop_position, drop_at[0]};
        drop_valid <= {drop_valid[0], 1'b1};
      end
      if (frame_s0 && frame_lead) begin
        last_lead       <= lead_position;
        last_lead_valid <= 1'b1;
        last_slip       <= lead_slip;
      end
      if (sfd_decision_taken.valid) begin
        decision_seen <= 1'b1;
      end
    end
  end

  assign distance       = base - rxin_trk_stream.tag;
  assign start_time_now = trk_acq_stream.tag + (tb_t'(start_lane) << UNIT_SHIFT);

  // output and start sample positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count         <= '0;
      last_start          <= '0;
      last_start_valid    <= 1'b0;
      detected            <= 1'b0;
      detect_pending      <= 1'b0;
      first_start_pending <= 1'b0;
      base                <= '0;
      last_sym            <= '0;
      last_sym_valid      <= 1'b0;
      last_start_time     <= '0;
      earlier_start_time  <= '0;
    end else begin
      cycle_count    <= cycle_count + 1'b1;
      detect_pending <= 1'b0;
      if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
        last_start_valid    <= 1'b0;
        last_sym_valid      <= 1'b0;
        detected            <= 1'b0;
        first_start_pending <= 1'b0;
      end else begin
        if (trk_sfd_sym.valid) begin
          last_sym       <= trk_sfd_sym.sym;
          last_sym_valid <= 1'b1;
        end
        if (start_any) begin
          last_start_time     <= start_time_now;
          earlier_start_time  <= last_start_time;
          last_start          <= start_position;
          last_start_valid    <= 1'b1;
          first_start_pending <= 1'b0;
        end
        if (acq_trk_detect.valid && running && !detected) begin
          detected <= 1'b1;
          detect_pending <= 1'b1;
          first_start_pending <= 1'b1;
          base <= acq_trk_detect.peak_time - (tb_t'(ctl_rx_cfg.cir.peak_tap) << UNIT_SHIFT);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else begin
      released <= 1'b1;
    end
  end

  // rst_n gates the checks as well, because a synchronized reset that is already low at time 0
  // never falls, so the flop keeps its random start value until the first edge
  assign check_enable = rst_n && released;

  // operation epoch, a new one at every start or abort
  // the input of a start cycle still comes from the earlier operation of the front end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (rx_clear) begin
      epoch <= epoch + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < STREAM_LATENCY; k++) begin
        epoch_pipe[k] <= '0;
      end
    end else begin
      epoch_pipe[0] <= epoch;
      for (int k = 1; k < STREAM_LATENCY; k++) begin
        epoch_pipe[k] <= epoch_pipe[k-1];
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!check_enable);

  // framing labels
  a_one_start :
  assert property (trk_acq_stream.valid |-> $onehot0(starts));

  a_one_drop :
  assert property (trk_acq_stream.valid |-> $onehot0(~use_lags));

  a_one_skip :
  assert property (trk_acq_stream.valid |-> $onehot0(skips));

  a_skip_lane :
  assert property (trk_acq_stream.valid && skips != '0 |-> !peak_zero && (skips & ~use_lags) == '0);

  a_skip_at_early_lead :
  assert property (frame_skip |-> frame_lead && lead_slip > 0 && !peak_zero);

  a_start_spacing :
  assert property (start_any && last_start_valid
                   |-> spacing == POSITION_W'(symbol_len)
                   + POSITION_W'(dropped_in_symbol != '0) - POSITION_W'(early_in_symbol != '0));

  a_one_slip_per_symbol :
  assert property (start_any && last_start_valid |-> $onehot0(
      {dropped_in_symbol, early_in_symbol}
  ));

  // delay, slips and rate
  a_slip_at_lead :
  assert property (lead_slip != '0 |-> frame_lead);

  a_lead_spacing :
  assert property (frame_s0 && frame_lead && !rx_clear && last_lead_valid
                   |-> lead_position - last_lead
                   == POSITION_W'(symbol_len) - POSITION_W'(signed'(last_slip)));

  a_lead_leaves_hysteresis :
  assert property (frame_lead && running |-> lead_mu >= -MU_HALF && lead_mu < MU_ONE + MU_HALF);

  a_mu_range :
  assert property (running |-> lane_mu[0] > -MU_ONE && lane_mu[1] > -MU_ONE && lane_mu[2] > -MU_ONE
                   && lane_mu[0] < 2 * MU_ONE && lane_mu[1] < 2 * MU_ONE
                   && lane_mu[2] < 2 * MU_ONE);

  // a step applies at the lead, one sample before a late slip takes it back
  a_mu_high :
  assert property (running |-> lane_mu[0] < MU_HIGH || frame_lead && lead_slip < 0
                   && frame_lead_lane == LANE_W'(0));

  a_mu_high_1 :
  assert property (running |-> lane_mu[1] < MU_HIGH || frame_lead && lead_slip < 0
                   && frame_lead_lane == LANE_W'(1));

  a_mu_high_2 :
  assert property (running |-> lane_mu[2] < MU_HIGH || frame_lead && lead_slip < 0
                   && frame_lead_lane == LANE_W'(2));

  a_rate_range :
  assert property (delay_rate <= RATE_LIMIT && delay_rate >= -RATE_LIMIT);

  a_rate_at_lead :
  assert property (running && !rx_clear && $past(
      running && !rx_clear
  ) && delay_rate != $past(
      delay_rate
  ) |-> $past(
      frame_lead
  ));

  a_first_start_lattice :
  assert property (start_any && first_start_pending
                   |-> (start_time_now - base) % (tb_t'(symbol_len) << UNIT_SHIFT) == '0);

  a_peak_range :
  assert property (detect_pending |-> distance[TB_W-1]
                   && distance >= -(tb_t'(DELTA_RANGE) << UNIT_SHIFT));

  a_framed_from_start :
  assert property ($rose(trk_acq_stream.framed) |-> start_any);

  a_seeded_rise :
  assert property ($rose(trk_acq_stream.seeded) |-> !start_any && trk_acq_stream.framed);

  a_seeded_stays :
  assert property ($past(
      trk_acq_stream.seeded
  ) && !$past(
      ctl_rx_cmd.start
  ) && !$past(
      ctl_rx_cmd.abort
  ) |-> trk_acq_stream.seeded);

  // symbol records, one per update sample, with the start time of their symbol
  a_record_only_framed :
  assert property (trk_sfd_sym.valid |-> trk_acq_stream.framed);

  a_record_time :
  assert property (trk_sfd_sym.valid |-> start_any && trk_sfd_sym.start_time == start_time_now
                   || last_start_valid && (trk_sfd_sym.start_time == last_start_time
                   || trk_sfd_sym.start_time == earlier_start_time));

  a_record_sequence :
  assert property (trk_sfd_sym.valid && last_sym_valid |-> trk_sfd_sym.sym == last_sym + 1'b1);

  a_record_first :
  assert property (trk_sfd_sym.valid && !last_sym_valid |-> trk_sfd_sym.sym == '0);

  a_record_mu :
  assert property (trk_sfd_sym.valid |-> trk_sfd_sym.mu > -MU_ONE && trk_sfd_sym.mu < 2 * MU_ONE);

  // idle
  a_idle_stream :
  assert property (trk_acq_stream.valid || trk_acq_stream.framed || trk_sfd_sym.valid |-> $past(
      running || ctl_rx_cmd.start
  ));

  // flush at start and abort
  a_flush_stream :
  assert property ($past(
      rx_clear
  ) |-> !trk_acq_stream.valid && !trk_acq_stream.framed && !trk_sfd_sym.valid);

  a_no_earlier_operation :
  assert property (trk_acq_stream.valid || trk_sfd_sym.valid |-> epoch_pipe[STREAM_LATENCY-1] == epoch);

  a_load_after_decision :
  assert property (loop_load |-> decision_seen);

  // shared dll multiplier and iterated cordic
  a_dll_event_spacing :
  assert property (dll_event |-> !dll_multiplying);

  a_cordic_one_vector :
  assert property (cordic_vector |-> !cordic_busy);

  // carrier gain from an own count of the products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_count <= '0;
    end else if (rx_clear) begin
      product_count <= '0;
    end else if (carrier_update && !carrier_seeded) begin
      product_count <= COUNT_W'(5);
    end else if (carrier_update && product_count != '1) begin
      product_count <= product_count + 1'b1;
    end
  end

  always_comb begin
    count_log2 = 0;
    for (int b = 0; b < COUNT_W; b++) begin
      if (product_count[b]) begin
        count_log2 = b;
      end
    end
    expected_shift = count_log2 < GEAR_SHIFT ? GEAR_SHIFT : count_log2;
    if (expected_shift > 32'(ctl_rx_cfg.trk.carrier_shift)) begin
      expected_shift = 32'(ctl_rx_cfg.trk.carrier_shift);
    end
    expected_gear = carrier_seeded && product_count < COUNT_W'(GEAR_PRODUCTS)
        && expected_shift < 32'(ctl_rx_cfg.trk.carrier_shift);
  end

  always_ff @(posedge clk) begin
    if (carrier_update) begin
      expected_freq <= carrier_freq + NCO_W'(carrier_step >>> expected_shift);
    end
  end

  a_carrier_gain :
  assert property (carrier_update && carrier_seeded && !rx_clear |=> carrier_freq == expected_freq);

  a_gear_not_negated :
  assert property (carrier_event && expected_gear |-> !carrier_negate);

  c_seeded :
  cover property ($rose(trk_acq_stream.seeded));

  c_gear_product :
  cover property (carrier_update && carrier_seeded && expected_gear);

  c_early_slip :
  cover property (start_any && last_start_valid && early_in_symbol != '0);

  c_late_slip_carried :
  cover property (frame_s0 && frame_lead && frame_lead_lane == LANE_W'(LANES - 1) && lead_slip < 0);

endmodule

bind itc_trk itc_trk_chk u_itc_trk_chk (
    .*,
    .dll_event      (u_loops.u_dll.event_valid),
    .dll_multiplying(u_loops.u_dll.valid_s[1] || u_loops.u_dll.valid_s[2]),
    .cordic_vector  (u_loops.u_carrier.u_cordic.vector_valid),
    .cordic_busy    (u_loops.u_carrier.u_cordic.busy),
    .carrier_update (u_loops.u_carrier.update_done),
    .carrier_seeded (u_loops.u_carrier.carrier_seeded),
    .carrier_step   (64'(u_loops.u_carrier.freq_step)),
    .carrier_freq   (u_loops.u_carrier.freq),
    .carrier_event  (u_loops.lags_event_s1.valid && u_loops.lags_event_s1.carrier),
    .carrier_negate (u_loops.lags_event_s1.negate)
);
