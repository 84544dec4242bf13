module itc_trk_chk
  import itc_pkg::*;
  import itc_trk_pkg::RATE_LIMIT;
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

    input logic                     frame_update,
    input logic        [LANE_W-1:0] frame_update_lane,
    input logic signed [       1:0] update_slip,
    input mu_t         [ LANES-1:0] lane_mu,
    input logic signed [RATE_W-1:0] delay_rate
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned POSITION_W = 32;
  localparam int unsigned ALIGN_LEAD = 42;
  localparam int unsigned DELTA_RANGE = 2 ** 16 - ALIGN_LEAD;
  localparam mu_t MU_ONE = mu_t'(1) <<< MU_FRAC_W;
  localparam mu_t MU_HALF = mu_t'(1) <<< (MU_FRAC_W - 1);
  localparam mu_t MU_LOW = mu_t'(3) <<< (MU_FRAC_W - 2);
  localparam mu_t MU_HIGH = mu_t'(7) <<< (MU_FRAC_W - 2);

  logic        [     LANES-1:0] starts;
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
  sym_t                         last_sym;
  logic                         last_sym_valid;
  tb_t                          start_time_now;
  tb_t                          last_start_time;
  tb_t                          earlier_start_time;
  logic        [     LANES-1:0] drops;
  logic                         drop_any;
  logic        [    LANE_W-1:0] drop_lane;
  logic        [POSITION_W-1:0] drop_position;
  logic        [POSITION_W-1:0] last_drop;
  logic                         last_drop_valid;
  logic        [POSITION_W-1:0] spacing;
  logic                         dropped_in_symbol;
  logic        [POSITION_W-1:0] input_count;
  logic        [POSITION_W-1:0] update_position;
  logic        [POSITION_W-1:0] last_update;
  logic                         last_update_valid;
  logic signed [           1:0] last_slip;

  assign symbol_len = tap_t'(ctl_rx_cfg.code.len) << $clog2(CHIP_NS);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      starts[k] = trk_acq_stream.lane[k].sym_start;
      drops[k]  = trk_acq_stream.valid && trk_acq_stream.framed && !trk_acq_stream.lane[k].use_lag;
    end
    start_any  = trk_acq_stream.framed && starts != '0;
    start_lane = starts[1] ? LANE_W'(1) : starts[2] ? LANE_W'(2) : LANE_W'(0);
    drop_any   = drops != '0;
    drop_lane  = drops[1] ? LANE_W'(1) : drops[2] ? LANE_W'(2) : LANE_W'(0);
  end

  assign start_position = LANES * cycle_count + POSITION_W'(start_lane);
  assign drop_position = LANES * cycle_count + POSITION_W'(drop_lane);
  assign spacing = start_position - last_start;
  assign dropped_in_symbol = last_drop_valid && last_drop >= last_start && last_drop < start_position;
  assign update_position = LANES * input_count + POSITION_W'(frame_update_lane);

  // dropped lags and update samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_drop         <= '0;
      last_drop_valid   <= 1'b0;
      input_count       <= '0;
      last_update       <= '0;
      last_update_valid <= 1'b0;
      last_slip         <= '0;
    end else begin
      input_count <= input_count + 1'b1;
      if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
        last_drop_valid   <= 1'b0;
        last_update_valid <= 1'b0;
      end else begin
        if (drop_any) begin
          last_drop       <= drop_position;
          last_drop_valid <= 1'b1;
        end
        if (frame_update && running) begin
          last_update       <= update_position;
          last_update_valid <= 1'b1;
          last_slip         <= update_slip;
        end
      end
    end
  end
  assign distance       = base - rxin_trk_stream.tag;
  assign start_time_now = trk_acq_stream.tag + (tb_t'(start_lane) << UNIT_SHIFT);

  // sample positions of the output stream and of the last start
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
      check_enable <= 1'b0;
    end else if (!check_enable) begin
      check_enable <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!check_enable);

  // framing labels
  a_one_start :
  assert property (trk_acq_stream.valid |-> $onehot0(starts));

  a_start_spacing :
  assert property (start_any && last_start_valid
                   |-> spacing == POSITION_W'(symbol_len)
                   || spacing == POSITION_W'(symbol_len) + 1'b1 && dropped_in_symbol
                   || spacing == POSITION_W'(symbol_len) - 1'b1 && !dropped_in_symbol);

  a_drop_lengthens :
  assert property (start_any && last_start_valid && dropped_in_symbol
                   |-> spacing == POSITION_W'(symbol_len) + 1'b1);

  a_one_drop :
  assert property (trk_acq_stream.valid |-> $onehot0(drops));

  a_one_drop_per_symbol :
  assert property (drop_any && last_drop_valid && last_start_valid
                   |-> last_drop < last_start || start_any && start_lane <= drop_lane);

  // delay, slips and rate
  a_slip_at_update :
  assert property (update_slip != '0 |-> frame_update);

  a_update_spacing :
  assert property (frame_update && running && !rx_clear && last_update_valid
                   |-> update_position - last_update
                   == POSITION_W'(symbol_len) - POSITION_W'(signed'(last_slip)));

  a_update_leaves_hysteresis :
  assert property (frame_update && running
                   |-> lane_mu[frame_update_lane] >= -MU_HALF
                   && lane_mu[frame_update_lane] < MU_ONE + MU_HALF);

  // a symbol of up to 1,017 samples at the rate limit moves theta by less than a quarter sample
  a_mu_range :
  assert property (running |-> lane_mu[0] >= -MU_LOW && lane_mu[1] >= -MU_LOW && lane_mu[2] >= -MU_LOW
                   && lane_mu[0] < MU_HIGH && lane_mu[1] < MU_HIGH && lane_mu[2] < MU_HIGH);

  a_rate_range :
  assert property (delay_rate <= RATE_LIMIT && delay_rate >= -RATE_LIMIT);

  a_rate_at_update :
  assert property (running && !rx_clear && $past(
      running && !rx_clear
  ) && delay_rate != $past(
      delay_rate
  ) |-> $past(
      frame_update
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

  c_seeded :
  cover property ($rose(trk_acq_stream.seeded));

endmodule

bind itc_trk itc_trk_chk u_itc_trk_chk (.*);
