module itc_trk_chk
  import itc_pkg::*;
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

    input logic running
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned POSITION_W = 32;
  localparam int unsigned ALIGN_LEAD = 42;
  localparam int unsigned DELTA_RANGE = 2 ** 16 - ALIGN_LEAD;

  logic [     LANES-1:0] starts;
  logic                  start_any;
  logic [    LANE_W-1:0] start_lane;
  logic [POSITION_W-1:0] cycle_count;
  logic [POSITION_W-1:0] last_start;
  logic                  last_start_valid;
  logic [POSITION_W-1:0] start_position;
  tap_t                  symbol_len;
  logic                  detected;
  logic                  detect_pending;
  tb_t                   base;
  tb_t                   distance;
  logic                  first_start_pending;
  logic                  check_enable;
  sym_t                  last_sym;

  assign symbol_len = tap_t'(ctl_rx_cfg.code.len) << $clog2(CHIP_NS);

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      starts[k] = trk_acq_stream.lane[k].sym_start;
    end
    start_any  = trk_acq_stream.framed && starts != '0;
    start_lane = starts[1] ? LANE_W'(1) : starts[2] ? LANE_W'(2) : LANE_W'(0);
  end

  assign start_position = LANES * cycle_count + POSITION_W'(start_lane);
  assign distance       = base - rxin_trk_stream.tag;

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
    end else begin
      cycle_count    <= cycle_count + 1'b1;
      detect_pending <= 1'b0;
      if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
        last_start_valid    <= 1'b0;
        detected            <= 1'b0;
        first_start_pending <= 1'b0;
      end else begin
        if (start_any) begin
          last_sym            <= trk_sfd_sym.sym;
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
                   |-> start_position - last_start == POSITION_W'(symbol_len));

  a_first_start_lattice :
  assert property (start_any && first_start_pending
                   |-> (trk_sfd_sym.start_time - base) % (tb_t'(symbol_len) << UNIT_SHIFT) == '0);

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

  // symbol records
  a_record_with_start :
  assert property (trk_acq_stream.framed |-> trk_sfd_sym.valid == start_any);

  a_record_only_framed :
  assert property (trk_sfd_sym.valid |-> trk_acq_stream.framed && start_any);

  a_record_time :
  assert property (trk_sfd_sym.valid |-> trk_sfd_sym.start_time
                   == trk_acq_stream.tag + (tb_t'(start_lane) << UNIT_SHIFT));

  a_record_sequence :
  assert property (trk_sfd_sym.valid && last_start_valid && !first_start_pending
                   |-> trk_sfd_sym.sym == last_sym + 1'b1);

  // idle
  a_idle_stream :
  assert property (trk_acq_stream.valid || trk_acq_stream.framed || trk_sfd_sym.valid |-> $past(
      running || ctl_rx_cmd.start
  ));

  c_seeded :
  cover property ($rose(trk_acq_stream.seeded));

endmodule

bind itc_trk itc_trk_chk u_itc_trk_chk (.*);
