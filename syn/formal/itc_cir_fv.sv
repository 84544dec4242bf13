module itc_cir_fv
  import itc_pkg::*;
#(
    // the bounded job adds the stream rules and checks the engine's own accesses as well
    parameter bit STREAM_RULES = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input rx_cfg_t      ctl_rx_cfg,
    input cmd_t         ctl_rx_cmd,
    input acq_stream_t  acq_cir_stream,
    input cir_rd_req_t  fpd_cir_rd,
    input cir_apb_req_t ctl_cir_rd
);

  localparam int unsigned SLOT_W = $clog2(CIR_TAPS_PER_WORD);

  cir_tl_stream_t cir_acq_tl;
  logic           cir_rxin_lock;
  cir_status_t    cir_unit_status;
  cir_rd_rsp_t    cir_fpd_rd;
  cir_apb_rsp_t   cir_ctl_rd;

  itc_cir u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rx_cfg     (ctl_rx_cfg),
      .ctl_rx_cmd     (ctl_rx_cmd),
      .acq_cir_stream (acq_cir_stream),
      .cir_acq_tl     (cir_acq_tl),
      .cir_rxin_lock  (cir_rxin_lock),
      .cir_unit_status(cir_unit_status),
      .fpd_cir_rd     (fpd_cir_rd),
      .cir_fpd_rd     (cir_fpd_rd),
      .ctl_cir_rd     (ctl_cir_rd),
      .cir_ctl_rd     (cir_ctl_rd)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // first-path reads only while the receive owns the banks
  logic request_q1;
  logic request_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q1 <= 1'b0;
      request_q2 <= 1'b0;
    end else begin
      request_q1 <= ctl_cir_rd.req;
      request_q2 <= request_q1;
    end
  end

  always_comb begin
    if (fpd_cir_rd.req) assume (cir_unit_status.owned);
  end

  // stream rules: taps in order modulo N, a tap repeated after a lane without use_lag, a tap
  // skipped at most once in four lanes, a symbol start where the tap wraps, framed and seeded
  // never fall, codes of 8 to 16 chips, configuration held from the start, no start while owned,
  // no sequence lanes, first-path reads of bank 0 only from acc_done on
  rx_cfg_t             cfg_q;
  tap_t                last_tap_q;
  logic                last_use_q;
  logic                last_repeat_q;
  logic    [LANES-1:0] last_skip_q;
  logic    [LANES-1:0] repeat_lane;
  logic    [LANES-1:0] skip_lane;
  logic                stream_seen_q;
  logic                framed_q;
  logic                seeded_q;
  logic                done_seen_q;
  tap_t                taps;

  assign taps = {ctl_rx_cfg.code.len, {SLOT_W{1'b0}}};

  function automatic tap_t tap_next(input tap_t tap, input tap_t count);
    return (tap == count - 1'b1) ? '0 : tap + 1'b1;
  endfunction

  always_comb begin
    repeat_lane[0] = stream_seen_q && acq_cir_stream.lane[0].tap == last_tap_q;
    skip_lane[0] = stream_seen_q &&
        acq_cir_stream.lane[0].tap == tap_next(tap_next(last_tap_q, taps), taps);
    for (int l = 1; l < LANES; l++) begin
      repeat_lane[l] = acq_cir_stream.lane[l].tap == acq_cir_stream.lane[l-1].tap;
      skip_lane[l] = acq_cir_stream.lane[l].tap ==
          tap_next(tap_next(acq_cir_stream.lane[l-1].tap, taps), taps);
    end
  end

  always_ff @(posedge clk) begin
    cfg_q <= ctl_rx_cfg;
    last_tap_q <= acq_cir_stream.lane[LANES-1].tap;
    last_use_q <= acq_cir_stream.lane[LANES-1].use_lag;
    last_repeat_q <= repeat_lane[LANES-1];
    last_skip_q <= acq_cir_stream.valid ? skip_lane : '0;
    stream_seen_q <= acq_cir_stream.valid && !ctl_rx_cmd.abort;
    done_seen_q <= (done_seen_q || cir_unit_status.acc_done) && rst_n && !ctl_rx_cmd.start
        && !ctl_rx_cmd.abort;
    framed_q <= acq_cir_stream.framed;
    seeded_q <= acq_cir_stream.seeded;
  end

  function automatic logic tap_follows(input tap_t tap, input tap_t previous,
                                       input logic previous_used, input logic previous_repeat,
                                       input tap_t count);
    return tap == tap_next(previous, count) || tap == tap_next(tap_next(previous, count), count) ||
        (!previous_used && !previous_repeat && tap == previous);
  endfunction

  always_comb begin
    if (STREAM_RULES && !init_q) begin
      assume (ctl_rx_cfg.code.len >= 8 && ctl_rx_cfg.code.len <= 16);
      if (ctl_rx_cmd.start) assume (!cir_unit_status.owned && !ctl_rx_cmd.abort);
      if (ctl_rx_cmd.start || cir_unit_status.owned) assume (ctl_rx_cfg == cfg_q);
      if (fpd_cir_rd.req) begin
        assume (fpd_cir_rd.bank == 1'b0 && (done_seen_q || cir_unit_status.acc_done));
      end
      assume (acq_cir_stream.valid == (cir_unit_status.owned || ctl_rx_cmd.start));
      if (acq_cir_stream.valid) begin
        for (int l = 0; l < LANES; l++) begin
          if (skip_lane[l]) begin
            for (int k = 0; k < LANES; k++) begin
              assume (!(k < l ? skip_lane[k] : last_skip_q[k]));
            end
          end
        end
        for (int l = 0; l < LANES; l++) begin
          assume (!acq_cir_stream.lane[l].sts && acq_cir_stream.lane[l].tap < taps);
        end
        if (stream_seen_q) begin
          assume (tap_follows(
              acq_cir_stream.lane[0].tap, last_tap_q, last_use_q, last_repeat_q, taps
          ));
          if (framed_q) assume (acq_cir_stream.framed);
          if (seeded_q) assume (acq_cir_stream.seeded);
        end
        for (int l = 1; l < LANES; l++) begin
          assume (tap_follows(
              acq_cir_stream.lane[l].tap,
              acq_cir_stream.lane[l-1].tap,
              acq_cir_stream.lane[l-1].use_lag,
              repeat_lane[l-1],
              taps
          ));
          assume (acq_cir_stream.lane[l].sym_start
              == (acq_cir_stream.lane[l].tap < acq_cir_stream.lane[l-1].tap));
        end
        assume (acq_cir_stream.lane[0].sym_start == (stream_seen_q
            ? acq_cir_stream.lane[0].tap < last_tap_q : acq_cir_stream.lane[0].tap == '0));
      end
    end
  end

  // window request two cycles back
  logic owned_q1;
  logic owned_q2;

  always_ff @(posedge clk) begin
    owned_q1 <= cir_unit_status.owned || ctl_rx_cmd.start;
    owned_q2 <= owned_q1;
  end

  // requesters of each bank: engine write at s7 or s8, engine read, first path, window
  logic [CIR_BANKS-1:0][4:0] users;

  always_comb begin
    for (int b = 0; b < CIR_BANKS; b++) begin
      users[b][0] = u_dut.write_pipe[7].valid && !u_dut.write_defer
          && u_dut.write_pipe[7].bank == b[0];
      users[b][1] = u_dut.read_valid_s1 && u_dut.read_bank_s1 == b[0];
      users[b][2] = fpd_cir_rd.req && fpd_cir_rd.bank == b[0];
      users[b][3] = u_dut.apb_take && ctl_cir_rd.bank == b[0];
      users[b][4] = u_dut.write_pipe[8].valid && u_dut.write_pipe[8].bank == b[0];
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      // the RAM never serves two requesters in one cycle, and the engine only while owned
      for (int b = 0; b < CIR_BANKS; b++) begin
        if (users[b][3]) assert (users[b][4] == 1'b0 && users[b][2:0] == '0);
        if (STREAM_RULES) assert ($countones(users[b]) <= 1);
        if (users[b][0] || users[b][1] || users[b][4]) assert (cir_unit_status.owned);
        if (users[b][3]) begin
          assert (u_dut.bank_en[b] && !u_dut.bank_we[b]);
          assert (u_dut.bank_addr[b] == ctl_cir_rd.tap[TAP_W-1:SLOT_W]);
        end
      end

      // every window request is answered two cycles later, with an error and zero data while
      // the receive owns the banks, and from the RAM otherwise
      assert (u_dut.apb_take == (ctl_cir_rd.req && !cir_unit_status.owned && !ctl_rx_cmd.start));
      assert (cir_ctl_rd.valid == request_q2);
      if (cir_ctl_rd.valid) begin
        assert (cir_ctl_rd.err == owned_q2);
        if (owned_q2) assert (cir_ctl_rd.data == '0);
      end
    end
  end

  // after acc_done the accumulation stays done and the engine has nothing left for bank 0
  if (STREAM_RULES) begin : g_done_kept
    always_comb begin
      if (rst_n && !init_q && done_seen_q) begin
        assert (u_dut.acc_state == 2'd2);
        for (int l = 0; l < LANES; l++) begin
          assert (!(u_dut.ctl_s1[l].engaged && u_dut.bank_s1 == 1'b0));
        end
        for (int s = 2; s <= 8; s++) begin
          assert (!(u_dut.write_pipe[s].valid && u_dut.write_pipe[s].bank == 1'b0));
        end
      end
    end
  end

  // owed lanes: OWE holds a completed count, engages only the words of the slip taps and updates
  // only those taps, and acc_done comes with nothing owed
  if (STREAM_RULES) begin : g_owed
    always_comb begin
      if (rst_n && !init_q) begin
        if (cir_unit_status.acc_done) assert (u_dut.slip_owed == '0);
        if (u_dut.acc_state == 2'd1) assert (u_dut.acc_count < u_dut.acc_target);
        if (u_dut.acc_state == 2'd3) begin
          assert (u_dut.acc_count == u_dut.acc_target);
          for (int l = 0; l < LANES; l++) begin
            if (u_dut.acc_lane[l]) begin
              assert (u_dut.lane_slip_word[l]);
              if (u_dut.update[l]) begin
                assert (u_dut.stream_s0.lane[l].tap == u_dut.slip_tap[0]
                    || u_dut.stream_s0.lane[l].tap == u_dut.slip_tap[1]);
              end
            end
          end
        end
      end
    end
  end

  // the pipeline invariants that make the engine's ownership inductive
  always_comb begin
    if (rst_n && !init_q && !cir_unit_status.owned) begin
      assert (!u_dut.valid_s0 && !u_dut.read_valid_s1);
      assert (u_dut.acc_state == 2'd0);
      for (int s = 2; s <= 8; s++) begin
        assert (!u_dut.write_pipe[s].valid);
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n && !init_q) begin
      cover (users[0][0] && ctl_cir_rd.req && ctl_cir_rd.bank == 1'b0);
      cover (users[1][3]);
      cover (cir_ctl_rd.valid && cir_ctl_rd.err);
    end
  end

  // reachability of the engine under the stream rules
  if (STREAM_RULES) begin : g_stream_cover
    always_comb begin
      if (rst_n && !init_q) begin
        cover (users[0][0] && acq_cir_stream.framed);
      end
    end
  end

endmodule
