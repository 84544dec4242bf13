// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the trackers reset on it
module itc_cir_chk
  import itc_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input cmd_t                                            ctl_rx_cmd,
    input acq_stream_t                                     acq_cir_stream,
    input cir_rd_req_t                                     fpd_cir_rd,
    input cir_rd_rsp_t                                     cir_fpd_rd,
    input cir_apb_req_t                                    ctl_cir_rd,
    input cir_apb_rsp_t                                    cir_ctl_rd,
    input cir_status_t                                     cir_unit_status,
    input cir_tl_stream_t                                  cir_acq_tl,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                            running,
    input logic                                            lock,
    input logic                                            acc_enter,
    input logic                                            seq_enter,
    input logic           [ ACC_SYM_W-1:0]                 acc_target,
    input logic           [           1:0]                 acc_state,
    input logic           [ ACC_SYM_W-1:0]                 acc_count,
    input logic           [           1:0]                 slip_owed,
    input logic                                            slip_overflow,
    input tap_t           [           1:0]                 slip_tap,
    input tap_t                                            taps,
    input logic           [     LANES-1:0]                 acc_lane,
    input logic           [     LANES-1:0]                 acc_update,
    input tap_t           [     LANES-1:0]                 lane_tap,
    input logic           [     LANES-1:0]                 tap_update_s1,
    input logic           [     LANES-1:0]                 mean_s1,
    input logic           [     LANES-1:0]                 drop_s1,
    input tap_t           [     LANES-1:0]                 tap_s1,
    input logic           [ CIR_BANKS-1:0]                 bank_en,
    input logic           [ CIR_BANKS-1:0]                 bank_we,
    input logic           [ CIR_BANKS-1:0][CIR_ADDR_W-1:0] bank_addr,
    input logic                                            read_valid_s1,
    input logic                                            read_bank_s1,
    input logic           [CIR_ADDR_W-1:0]                 read_word_s1,
    input logic                                            apb_take,
    input logic           [     LANES-1:0]                 end_s1,
    input logic           [     LANES-1:0]                 capture_s2,
    input logic           [     LANES-1:0][           1:0] capture_buffer_s2,
    input logic           [     LANES-1:0]                 lane_write_s4,
    input logic           [     LANES-1:0][           1:0] lane_write_buffer_s4,
    input logic           [           8:2][          10:0] write_pipe,
    input logic                                            write_defer
);

  localparam int unsigned SLOT_W = $clog2(CIR_TAPS_PER_WORD);
  localparam int unsigned WRITE_STAGE = 7;
  localparam int unsigned LATE_STAGE = 8;
  localparam logic [1:0] ACC_OWE = 2'd3;

  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [CIR_ADDR_W-1:0] word;
    logic [1:0]            buffer;
  } access_t;

  access_t [ LATE_STAGE:2]                writes;
  logic    [          3:0]                pending;

  logic    [CIR_BANKS-1:0][CIR_WORDS-1:0] written;
  logic                                   done_seen;
  logic                                   seq_seen;
  logic                                   seq_done_seen;
  logic    [CIR_BANKS-1:0][          3:0] users;
  logic    [ACC_SYM_W-1:0]                tap_count     [CIR_TAPS];
  logic                                   tap_short;
  logic    [    LANES-1:0][ACC_SYM_W-1:0] tap_weight;
  sym_t                                   final_lead;

  // every start and abort opens a new operation, and each stage carries the operation it entered in
  localparam int unsigned TL_STAGE = 5;
  localparam int unsigned DONE_STAGE = 9;
  localparam int unsigned OPERATION_W = 8;

  logic [OPERATION_W-1:0] operation;
  logic [OPERATION_W-1:0] stage_operation[  0:TL_STAGE];
  logic [OPERATION_W-1:0] write_operation[2:LATE_STAGE];
  logic [OPERATION_W-1:0] done_operation [1:DONE_STAGE];

  // words written this pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      for (int b = 0; b < CIR_BANKS; b++) begin
        if (ctl_rx_cmd.start || (b == 0 && acc_enter) || (b == 1 && seq_enter)) begin
          written[b] <= '0;
        end else if (bank_en[b] && bank_we[b]) begin
          written[b][bank_addr[b]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      done_seen <= 1'b0;
    end else if (cir_unit_status.acc_done) begin
      done_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_seen      <= 1'b0;
      seq_done_seen <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      seq_seen      <= 1'b0;
      seq_done_seen <= 1'b0;
    end else begin
      if (seq_enter) seq_seen <= 1'b1;
      if (cir_unit_status.sts_done) seq_done_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operation <= '0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      operation <= operation + 1'b1;
    end
  end

  // stream cycles are taken only when no start or abort comes, so s0 holds the operation of the
  // cycle before, and the stages move every cycle
  always_ff @(posedge clk) begin
    stage_operation[0] <= operation;
    for (int s = 1; s <= TL_STAGE; s++) begin
      stage_operation[s] <= stage_operation[s-1];
    end
    done_operation[1] <= stage_operation[0];
    for (int s = 2; s <= DONE_STAGE; s++) begin
      done_operation[s] <= done_operation[s-1];
    end
    write_operation[2] <= stage_operation[1];
    for (int s = 3; s <= LATE_STAGE; s++) begin
      write_operation[s] <= write_operation[s-1];
    end
  end

  assign final_lead = cir_unit_status.final_sym - cir_unit_status.last_sym;

  // symbols that each bank-0 update adds, D_t + 1 for a hit in RUN and D_t in OWE
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      tap_weight[l] = ACC_SYM_W'(!drop_s1[l]) + ACC_SYM_W'(mean_s1[l]);
    end
  end

  // bank-0 updates of every tap since the accumulation began, taken in s1 where the straddled
  // lane is known, and checked one cycle after acc_done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_short <= 1'b0;
      for (int t = 0; t < CIR_TAPS; t++) tap_count[t] <= '0;
    end else begin
      tap_short <= 1'b0;
      if (ctl_rx_cmd.start || acc_enter) begin
        for (int t = 0; t < CIR_TAPS; t++) tap_count[t] <= '0;
      end else begin
        for (int l = 0; l < LANES; l++) begin
          if (tap_update_s1[l]) tap_count[tap_s1[l]] <= tap_count[tap_s1[l]] + tap_weight[l];
        end
      end
      if (cir_unit_status.acc_done) begin
        for (int t = 0; t < CIR_TAPS; t++) begin
          if (t < int'(taps) && tap_count[t] != acc_target) tap_short <= 1'b1;
        end
      end
    end
  end

  // buffers still waiting for their write
  // stage 2 is left out, because it can hold the write of the visit being loaded when that visit
  // starts and ends in one cycle
  assign writes = write_pipe;

  always_comb begin
    pending = '0;
    for (int s = 3; s < WRITE_STAGE; s++) begin
      if (writes[s].valid) pending[writes[s].buffer] = 1'b1;
    end
    if (write_defer) pending[writes[WRITE_STAGE].buffer] = 1'b1;
  end

  // bank requesters
  always_comb begin
    for (int b = 0; b < CIR_BANKS; b++) begin
      users[b][0] = bank_en[b] && bank_we[b];
      users[b][1] = read_valid_s1 && read_bank_s1 == b[0];
      users[b][2] = fpd_cir_rd.req && fpd_cir_rd.bank == b[0];
      users[b][3] = apb_take && ctl_cir_rd.bank == b[0];
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar b = 0; b < CIR_BANKS; b++) begin : g_bank
    a_one_access :
    assert property ($onehot0(users[b]));
    a_engine_owned :
    assert property (users[b][0] || users[b][1] |-> running);
  end

  a_read_written :
  assert property (read_valid_s1 |-> written[read_bank_s1][read_word_s1]);

  // stream assumptions and word schedule
  a_one_symbol_start :
  assert property (acq_cir_stream.valid |-> $onehot0(
      {
        acq_cir_stream.lane[2].sym_start,
        acq_cir_stream.lane[1].sym_start,
        acq_cir_stream.lane[0].sym_start
      }
  ));
  a_one_visit_end :
  assert property ($onehot0(end_s1));

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar k = 0; k < LANES; k++) begin : g_other
      a_buffer_disjoint :
      assert property (
        !(capture_s2[l] && lane_write_s4[k] && capture_buffer_s2[l] == lane_write_buffer_s4[k]));
    end
    a_buffer_written :
    assert property (capture_s2[l] |-> !pending[capture_buffer_s2[l]]);
  end

  // accumulation
  a_done_once :
  assert property (cir_unit_status.acc_done |-> !done_seen && running);
  a_done_count :
  assert property (cir_unit_status.acc_done |-> cir_unit_status.acc_count == acc_target);
  // a sequence cycle inside the accumulation takes no lane of bank 0, and it comes only after the
  // match, which the start-of-frame rule then reports as CIR short
  a_tap_count :
  assert property (!tap_short || seq_seen);
  a_done_owed :
  assert property (cir_unit_status.acc_done |-> slip_owed == '0);
  a_slip_single :
  assert property (!slip_overflow);
  a_final_sym :
  assert property (cir_unit_status.acc_done |-> !final_lead[SYM_W-1]);
  a_owe_entry :
  assert property (acc_state == ACC_OWE |-> acc_count == acc_target);
  for (genvar l = 0; l < LANES; l++) begin : g_owed
    a_owe_lanes :
    assert property (acc_state == ACC_OWE && acc_lane[l]
                     |-> (lane_tap[l][TAP_W-1:SLOT_W] == slip_tap[0][TAP_W-1:SLOT_W]
                     || lane_tap[l][TAP_W-1:SLOT_W] == slip_tap[1][TAP_W-1:SLOT_W])
                     && (!acc_update[l] || lane_tap[l] == slip_tap[0] || lane_tap[l] == slip_tap[1]));
  end
  a_sts_done_once :
  assert property (cir_unit_status.sts_done |-> !seq_done_seen && seq_seen && running);
  a_lock_kept :
  assert property (lock && !ctl_rx_cmd.abort && !ctl_rx_cmd.start |=> lock);
  a_owned :
  assert property (cir_unit_status.owned == running);

  // no output of an earlier operation
  a_tl_current :
  assert property (cir_acq_tl.valid |-> stage_operation[TL_STAGE] == operation);
  a_write_current :
  assert property (writes[WRITE_STAGE].valid && !write_defer
                   |-> write_operation[WRITE_STAGE] == operation);
  a_late_write_current :
  assert property (writes[LATE_STAGE].valid |-> write_operation[LATE_STAGE] == operation);
  a_done_current :
  assert property (cir_unit_status.acc_done || cir_unit_status.sts_done
                   |-> done_operation[DONE_STAGE] == operation);

  // read ports
  a_fpd_owned :
  assert property (fpd_cir_rd.req |-> running);
  a_fpd_answer :
  assert property (fpd_cir_rd.req |-> ##2 cir_fpd_rd.valid);
  a_fpd_no_extra :
  assert property (cir_fpd_rd.valid |-> $past(fpd_cir_rd.req, 2));
  a_apb_answer :
  assert property (ctl_cir_rd.req |-> ##2 cir_ctl_rd.valid);
  a_apb_no_extra :
  assert property (cir_ctl_rd.valid |-> $past(ctl_cir_rd.req, 2));
  a_apb_owned :
  assert property (ctl_cir_rd.req && (running || ctl_rx_cmd.start)
                   |-> ##2 cir_ctl_rd.err && cir_ctl_rd.data == '0);
  a_apb_free :
  assert property (ctl_cir_rd.req && !running && !ctl_rx_cmd.start |-> ##2 !cir_ctl_rd.err);

  // a window read reaches the RAM only while no receive owns it
  a_apb_take :
  assert property (apb_take == (ctl_cir_rd.req && !running && !ctl_rx_cmd.start));
  a_apb_access :
  assert property (apb_take |-> bank_en[ctl_cir_rd.bank] && !bank_we[ctl_cir_rd.bank]
                   && bank_addr[ctl_cir_rd.bank] == ctl_cir_rd.tap[TAP_W-1:SLOT_W]);

endmodule

bind itc_cir itc_cir_chk u_cir_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_rx_cmd(ctl_rx_cmd),
    .acq_cir_stream(acq_cir_stream),
    .fpd_cir_rd(fpd_cir_rd),
    .cir_fpd_rd(cir_fpd_rd),
    .ctl_cir_rd(ctl_cir_rd),
    .cir_ctl_rd(cir_ctl_rd),
    .cir_unit_status(cir_unit_status),
    .cir_acq_tl(cir_acq_tl),
    .running(running),
    .lock(lock),
    .acc_enter(acc_enter),
    .seq_enter(seq_enter),
    .acc_target(acc_target),
    .acc_state(acc_state),
    .acc_count(acc_count),
    .slip_owed(slip_owed),
    .slip_overflow(slip_overflow),
    .slip_tap(slip_tap),
    .taps(taps),
    .acc_lane(acc_lane),
    .acc_update(acc_lane & update),
    .lane_tap({stream_s0.lane[2].tap, stream_s0.lane[1].tap, stream_s0.lane[0].tap}),
    .tap_update_s1       ({
      ctl_s1[2].update && !straddle_s1,
      ctl_s1[1].update,
      ctl_s1[0].update
    } & {LANES{bank_s1 == 1'b0 && !flush}}),
    .mean_s1(mean_s1),
    .drop_s1(drop_s1),
    .tap_s1({data_s1[2].tap, data_s1[1].tap, data_s1[0].tap}),
    .bank_en(bank_en),
    .bank_we(bank_we),
    .bank_addr(bank_addr),
    .read_valid_s1(read_valid_s1),
    .read_bank_s1(read_bank_s1),
    .read_word_s1(read_word_s1),
    .apb_take(apb_take),
    .end_s1(end_s1),
    .capture_s2(capture_s2),
    .capture_buffer_s2(capture_buffer_s2),
    .lane_write_s4(lane_write_s4),
    .lane_write_buffer_s4(lane_write_buffer_s4),
    .write_pipe(write_pipe),
    .write_defer(write_defer)
);
