module itc_cir
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // only some fields are read
    input rx_cfg_t     ctl_rx_cfg,
    input cmd_t        ctl_rx_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input acq_stream_t acq_cir_stream,

    output cir_tl_stream_t cir_acq_tl,
    output logic           cir_rxin_lock,
    output cir_status_t    cir_unit_status,

    input  cir_rd_req_t  fpd_cir_rd,
    output cir_rd_rsp_t  cir_fpd_rd,
    input  cir_apb_req_t ctl_cir_rd,
    output cir_apb_rsp_t cir_ctl_rd
);

  localparam int unsigned SLOT_W = $clog2(CIR_TAPS_PER_WORD);
  localparam int unsigned BUFFERS = 4;
  localparam int unsigned BUFFER_W = $clog2(BUFFERS);
  localparam int unsigned WRITE_STAGE = 7;
  localparam int unsigned LATE_STAGE = 8;
  localparam int unsigned DONE_STAGE = 9;
  localparam int unsigned ACC_SHIFT_FREE = 1024;
  localparam logic BANK_ACC = 1'b0;
  localparam logic BANK_TL = 1'b1;
  localparam int unsigned SLIPS = 2;
  localparam int unsigned SLIP_S = 0;
  localparam int unsigned SLIP_O = 1;

  typedef enum logic [1:0] {
    ACC_WAIT,
    ACC_RUN,
    ACC_DONE,
    ACC_OWE
  } acc_state_e;

  typedef enum logic [1:0] {
    SEQ_WAIT,
    SEQ_RUN,
    SEQ_DONE
  } seq_state_e;

  typedef struct packed {
    logic engaged;
    logic update;
    logic start;
    logic first;
  } lane_ctl_t;

  typedef struct packed {
    logic                  trigg;
    logic [CIR_ADDR_W-1:0] word;
    logic [SLOT_W-1:0]     slot;
    logic [BUFFER_W-1:0]   buffer;
    tap_t                  tap;
    logic signed [CIR_W:0] raw_i;
    logic signed [CIR_W:0] raw_q;
  } lane_data_t;

  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [CIR_ADDR_W-1:0] word;
    logic [BUFFER_W-1:0]   buffer;
  } access_t;

  // receive control
  logic                                         rx_start;
  logic                                         rx_abort;
  logic                                         flush;
  logic                                         running;
  logic                                         running_next;
  tap_t                                         taps;
  logic                                         acc_shift;
  logic        [ ACC_SYM_W-1:0]                 acc_target;

  // stage s0 and lane decode
  // the valid bit of the copy is replaced by valid_s0
  /* verilator lint_off UNUSEDSIGNAL */
  acq_stream_t                                  stream_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         valid_s0;
  logic                                         sym_any_s0;
  logic        [    LANE_W-1:0]                 sym_lane_s0;
  sym_t                                         sym_next_s0;
  logic        [     LANES-1:0]                 tap_ok;
  logic        [     LANES-1:0]                 trigg_lane;
  logic        [     LANES-1:0]                 acc_lane;
  logic        [     LANES-1:0]                 seq_lane;
  logic        [     LANES-1:0]                 sts_s0;
  logic                                         seq_cycle;
  logic        [     LANES-1:0]                 engaged;
  logic        [     LANES-1:0]                 start;
  logic        [     LANES-1:0]                 first;
  logic        [     LANES-1:0]                 update;
  logic        [     LANES-1:0][  BUFFER_W-1:0] buffer;
  logic        [     LANES-1:0]                 prev_engaged;
  logic        [     LANES-1:0][CIR_ADDR_W-1:0] prev_word;
  logic        [     LANES-1:0][CIR_ADDR_W-1:0] word;
  logic                                         cycle_bank;
  logic        [  BUFFER_W-1:0]                 buffer_count;
  logic        [  BUFFER_W-1:0]                 buffer_base;
  logic        [ CIR_WORDS-1:0]                 visited_acc;
  logic        [ CIR_WORDS-1:0]                 visited_tl;
  logic        [ CIR_WORDS-1:0]                 visited_view;
  logic        [ CIR_WORDS-1:0]                 visited_set;
  lane_ctl_t   [     LANES-1:0]                 ctl_next;
  lane_data_t  [     LANES-1:0]                 data_next;

  // accumulation control
  acc_state_e                                   acc_state;
  acc_state_e                                   acc_state_next;
  logic        [ ACC_SYM_W-1:0]                 acc_count;
  logic        [ ACC_SYM_W-1:0]                 acc_count_inc;
  sym_t                                         last_sym;
  logic                                         lock;
  logic                                         acc_enter;
  logic                                         acc_restart;
  logic                                         acc_symbol_end;
  logic                                         acc_finish;
  logic                                         acc_complete;
  logic                                         lock_set;

  // slip taps p - 2 and p - 1
  tap_t        [     SLIPS-1:0]                 slip_tap;
  logic        [     SLIPS-1:0]                 slip_owed;
  logic        [     SLIPS-1:0]                 owed_next;
  logic        [     SLIPS-1:0]                 slip_seen;
  logic        [     SLIPS-1:0]                 seen_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic                                         slip_overflow;
  logic        [     LANES-1:0]                 mean_s1;
  logic        [     LANES-1:0]                 drop_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_t                                         final_sym;
  sym_t                                         final_next;
  logic                                         owe_cut;
  logic        [     LANES-1:0][     SLIPS-1:0] lane_hit;
  logic        [     LANES-1:0]                 lane_straddle;
  logic                                         lane_candidate;
  logic        [     LANES-1:0]                 lane_slip_word;
  logic        [CIR_ADDR_W-1:0]                 closing_word;
  logic        [CIR_ADDR_W-1:0]                 closing_next;
  logic        [     LANES-1:0]                 acc_quiet;
  logic        [     LANES-1:0]                 slip_capture;
  logic        [     LANES-1:0]                 slip_mean;
  logic        [     LANES-1:0]                 slip_drop;
  sym_t        [     LANES-1:0]                 lane_sym;
  corr_t       [     LANES-1:0]                 slip_y_s0;
  corr_t       [     LANES-1:0]                 slip_y_s1;
  logic                                         straddle_s1;
  logic                                         resolved_s1;
  logic        [     LANES-1:0]                 step_valid_s1;
  logic        [     LANES-1:0][      CORR_W:0] step_i_s1;
  logic        [     LANES-1:0][      CORR_W:0] step_q_s1;

  // sequence pass control
  seq_state_e                                   seq_state;
  logic                                         seq_enter;
  logic                                         seq_end;
  logic                                         seq_cut;
  logic                                         seq_s1;

  // pipeline stages s1 to s9
  logic                                         valid_s1;
  logic                                         bank_s1;
  tb_t                                          tag_s1;
  sym_t                                         sym_s1;
  lane_ctl_t   [     LANES-1:0]                 ctl_s1;
  lane_data_t  [     LANES-1:0]                 data_s1;
  logic                                         valid_s2;
  tb_t                                          tag_s2;
  sym_t                                         sym_s2;
  lane_ctl_t   [     LANES-1:0]                 ctl_s2;
  lane_data_t  [     LANES-1:0]                 data_s2;
  logic                                         valid_s3;
  tb_t                                          tag_s3;
  sym_t                                         sym_s3;
  lane_ctl_t   [     LANES-1:0]                 ctl_s3;
  lane_data_t  [     LANES-1:0]                 data_s3;
  logic                                         valid_s4;
  tb_t                                          tag_s4;
  sym_t                                         sym_s4;
  logic                                         valid_s5;
  tb_t                                          tag_s5;
  sym_t                                         sym_s5;
  tl_lane_t    [     LANES-1:0]                 tl_s5;
  logic        [     LANES-1:0]                 end_s1;
  logic                                         read_valid_s1;
  logic                                         read_bank_s1;
  logic        [CIR_ADDR_W-1:0]                 read_word_s1;
  logic                                         read_bank_s2;
  access_t     [  LATE_STAGE:2]                 write_pipe;
  logic                                         write_defer;
  logic        [  DONE_STAGE:1]                 done_pipe;
  logic        [  DONE_STAGE:1]                 seq_done_pipe;

  // word buffers
  cir_word_t   [   BUFFERS-1:0]                 word_buffer;
  logic        [     LANES-1:0]                 capture_s2;
  logic        [     LANES-1:0][  BUFFER_W-1:0] capture_buffer_s2;
  cir_val_t    [     LANES-1:0]                 old_s3;
  logic        [     LANES-1:0]                 lane_write_s4;
  logic        [     LANES-1:0][    SLOT_W-1:0] lane_write_slot_s4;
  logic        [     LANES-1:0][  BUFFER_W-1:0] lane_write_buffer_s4;
  cir_val_t    [     LANES-1:0]                 lane_write_value_s4;

  // banks and read ports
  logic        [ CIR_BANKS-1:0]                 bank_en;
  logic        [ CIR_BANKS-1:0]                 bank_we;
  logic        [ CIR_BANKS-1:0][CIR_ADDR_W-1:0] bank_addr;
  cir_word_t   [ CIR_BANKS-1:0]                 bank_rdata;
  cir_word_t                                    write_data;
  logic                                         apb_take;
  logic                                         apb_valid_s1;
  logic                                         apb_err_s1;
  logic                                         apb_bank_s1;
  logic        [    SLOT_W-1:0]                 apb_slot_s1;
  logic                                         apb_imag_s1;
  logic                                         fpd_valid_s1;
  logic                                         fpd_bank_s1;
  logic                                         fpd_valid_s2;
  cir_word_t                                    fpd_data_s2;
  logic                                         apb_valid_s2;
  logic                                         apb_err_s2;
  logic        [APB_DATA_W-1:0]                 apb_data_s2;
  cir_val_t                                     apb_value;

  assign rx_start     = ctl_rx_cmd.start && !ctl_rx_cmd.abort;
  assign rx_abort     = ctl_rx_cmd.abort;
  assign running_next = (running || rx_start) && !rx_abort;

  // a start cancels the stages like an abort, because it can also end a receive that ran
  assign flush        = ctl_rx_cmd.start || ctl_rx_cmd.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (rx_start || rx_abort) begin
      running <= rx_start;
    end
  end

  // configuration, stable while running
  assign taps = {ctl_rx_cfg.code.len, {SLOT_W{1'b0}}};
  assign acc_shift = ctl_rx_cfg.cir.acc_symbols > ACC_SYM_W'(ACC_SHIFT_FREE);
  assign acc_target = (ctl_rx_cfg.cir.acc_symbols == '0) ? ACC_SYM_W'(1)
      : ctl_rx_cfg.cir.acc_symbols;

  // stage s0: stream register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= acq_cir_stream.valid && running_next && !ctl_rx_cmd.start;
    end
  end

  always_ff @(posedge clk) begin
    if (acq_cir_stream.valid) begin
      stream_s0 <= acq_cir_stream;
    end
  end

  // symbol start of the cycle, at most one because N >= 64
  always_comb begin
    sym_any_s0  = 1'b0;
    sym_lane_s0 = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (stream_s0.lane[l].sym_start) begin
        sym_any_s0  = 1'b1;
        sym_lane_s0 = LANE_W'(l);
      end
    end
  end

  assign sym_next_s0 = stream_s0.sym + sym_t'(sym_lane_s0 != '0);

  // sequence cycles engage only their sts lanes, in bank 1
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sts_s0[l] = stream_s0.lane[l].sts;
    end
  end

  assign seq_cycle = |sts_s0;
  assign seq_enter = running && valid_s0 && seq_state == SEQ_WAIT && |sts_s0;
  assign seq_end   = running && valid_s0 && seq_state == SEQ_RUN && !(&sts_s0);
  assign seq_cut   = running && !valid_s0 && seq_state == SEQ_RUN;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      seq_lane[l] = running && valid_s0 && seq_state != SEQ_DONE && sts_s0[l] && tap_ok[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= SEQ_WAIT;
    end else if (rx_start || rx_abort) begin
      seq_state <= SEQ_WAIT;
    end else if (seq_end || seq_cut) begin
      seq_state <= SEQ_DONE;
    end else if (seq_enter) begin
      seq_state <= SEQ_RUN;
    end
  end

  // accumulation state per cycle
  assign acc_count_inc = acc_count + 1'b1;
  assign owe_cut = running && acc_state == ACC_OWE && (!valid_s0 || seq_cycle);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      slip_y_s0[l].i = stream_s0.lane[l].y.i >>> acc_shift;
      slip_y_s0[l].q = stream_s0.lane[l].y.q >>> acc_shift;
      slip_y_s1[l].i = data_s1[l].raw_i[CORR_W-1:0];
      slip_y_s1[l].q = data_s1[l].raw_q[CORR_W-1:0];
      lane_slip_word[l] = stream_s0.lane[l].tap[TAP_W-1:SLOT_W] == slip_tap[SLIP_S][TAP_W-1:SLOT_W]
          || stream_s0.lane[l].tap[TAP_W-1:SLOT_W] == slip_tap[SLIP_O][TAP_W-1:SLOT_W];
      lane_sym[l] = stream_s0.sym
          + sym_t'(sym_any_s0 && sym_lane_s0 != '0 && LANE_W'(l) >= sym_lane_s0);
    end
  end

  itc_cir_slip u_slip (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .clear        (flush || acc_enter || acc_restart),
      .taps         (taps),
      .peak_tap     (ctl_rx_cfg.cir.peak_tap),
      .slip_tap     (slip_tap),
      .lane_s0      (stream_s0.lane),
      .y_s0         (slip_y_s0),
      .hit_s0       (lane_hit),
      .straddle_s0  (lane_straddle),
      .candidate_s0 (lane_candidate),
      .capture_s0   (slip_capture),
      .mean_s0      (slip_mean),
      .drop_s0      (slip_drop),
      .y_s1         (slip_y_s1),
      .straddle_s1  (straddle_s1),
      .resolved_s1  (resolved_s1),
      .step_valid_s1(step_valid_s1),
      .step_i_s1    (step_i_s1),
      .step_q_s1    (step_q_s1),
      .mean_s1      (mean_s1),
      .drop_s1      (drop_s1)
  );

  // lanes in stream order, because one cycle can end a symbol, enter OWE, take an owed lane and
  // enter DONE
  always_comb begin
    acc_enter      = 1'b0;
    acc_restart    = 1'b0;
    acc_symbol_end = 1'b0;
    acc_finish     = 1'b0;
    acc_complete   = 1'b0;
    acc_state_next = acc_state;
    owed_next      = slip_owed;
    seen_next      = slip_seen;
    slip_overflow  = 1'b0;
    final_next     = final_sym;
    closing_next   = closing_word;
    for (int l = 0; l < LANES; l++) begin
      tap_ok[l]       = stream_s0.lane[l].tap < taps;
      trigg_lane[l]   = running && valid_s0 && !stream_s0.framed && !seq_cycle && tap_ok[l];
      acc_lane[l]     = 1'b0;
      acc_quiet[l]    = 1'b0;
      slip_capture[l] = 1'b0;
      slip_mean[l]    = 1'b0;
      slip_drop[l]    = 1'b0;
    end

    // lane 2 of the cycle before, once the lane after it is known
    if (resolved_s1) begin
      owed_next[SLIP_S] = 1'b0;
      seen_next[SLIP_S] = 1'b1;
    end

    if (owe_cut) begin
      acc_state_next = ACC_DONE;
    end else if (running && valid_s0 && !seq_cycle) begin
      if (acc_state != ACC_WAIT && acc_state != ACC_DONE && stream_s0.hold) begin
        acc_restart    = 1'b1;
        acc_state_next = ACC_WAIT;
        owed_next      = '0;
        seen_next      = '0;
      end else begin
        for (int l = 0; l < LANES; l++) begin
          if (sym_any_s0 && LANE_W'(l) == sym_lane_s0) begin
            if (acc_state_next == ACC_WAIT) begin
              if (stream_s0.framed && stream_s0.seeded && !stream_s0.hold) begin
                acc_enter      = 1'b1;
                acc_state_next = ACC_RUN;
                owed_next      = '0;
                seen_next      = '0;
              end
            end else if (acc_state_next == ACC_RUN) begin
              acc_symbol_end = 1'b1;
              acc_finish     = acc_count_inc >= acc_target;
              slip_overflow  = |(owed_next & ~seen_next);
              owed_next      = owed_next | ~seen_next;
              seen_next      = '0;
              if (acc_finish && owed_next == '0) begin
                acc_state_next = ACC_DONE;
                acc_complete   = 1'b1;
                final_next     = sym_next_s0 - 1'b1;
              end else if (acc_finish) begin
                acc_state_next = ACC_OWE;
              end
            end
          end

          // a hit adds the mean of its neighbours for a symbol without one
          if (acc_state_next == ACC_RUN) begin
            acc_lane[l]  = tap_ok[l];
            acc_quiet[l] = lane_straddle[l];
            for (int t = 0; t < SLIPS; t++) begin
              if (lane_hit[l][t]) begin
                slip_capture[l] = 1'b1;
                slip_mean[l]    = owed_next[t];
                owed_next[t]    = 1'b0;
                seen_next[t]    = 1'b1;
              end
            end
            if (l == LANES - 1 && lane_candidate) begin
              slip_capture[l] = 1'b1;
              slip_mean[l]    = owed_next[SLIP_S];
            end
          end

          // owed lanes visit the whole words of both slip taps and update only the first hit,
          // and once nothing is owed only the rest of the closing visit follows
          if (acc_state_next == ACC_OWE) begin
            if (owed_next == '0 && stream_s0.lane[l].tap[TAP_W-1:SLOT_W] != closing_next) begin
              acc_state_next = ACC_DONE;
              acc_complete   = 1'b1;
            end else if (lane_slip_word[l]) begin
              acc_lane[l] = tap_ok[l];
              for (int t = 0; t < SLIPS; t++) begin
                if (lane_hit[l][t] && owed_next[t]) begin
                  slip_drop[l] = 1'b1;
                  owed_next[t] = 1'b0;
                  if (owed_next == '0) final_next = lane_sym[l];
                end
              end
              if (l == LANES - 1 && lane_candidate && owed_next[SLIP_S]) begin
                slip_drop[l] = 1'b1;
                if (!owed_next[SLIP_O]) final_next = lane_sym[l];
              end
              if (slip_drop[l]) closing_next = stream_s0.lane[l].tap[TAP_W-1:SLOT_W];
              slip_mean[l] = slip_drop[l];
              acc_quiet[l] = !slip_drop[l];
            end
          end
        end
      end
    end
  end

  assign lock_set = (acc_enter && ctl_rx_cfg.cir.lock_symbols == '0)
      || (acc_symbol_end && acc_count_inc >= ctl_rx_cfg.cir.lock_symbols) || acc_finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state    <= ACC_WAIT;
      acc_count    <= '0;
      last_sym     <= '0;
      lock         <= 1'b0;
      slip_owed    <= '0;
      slip_seen    <= '0;
      final_sym    <= '0;
      closing_word <= '0;
    end else if (rx_start || rx_abort) begin
      acc_state    <= ACC_WAIT;
      acc_count    <= '0;
      last_sym     <= '0;
      lock         <= 1'b0;
      slip_owed    <= '0;
      slip_seen    <= '0;
      final_sym    <= '0;
      closing_word <= '0;
    end else if (running) begin
      acc_state    <= acc_state_next;
      closing_word <= closing_next;
      slip_owed    <= owed_next;
      slip_seen    <= seen_next;
      final_sym    <= final_next;
      if (acc_enter || acc_restart) begin
        acc_count <= '0;
      end else if (acc_symbol_end) begin
        acc_count <= acc_count_inc;
        last_sym  <= sym_next_s0 - 1'b1;
      end
      if (lock_set) begin
        lock <= 1'b1;
      end
    end
  end

  // lane decode
  assign cycle_bank = (stream_s0.framed && !seq_cycle) ? BANK_ACC : BANK_TL;
  assign engaged = trigg_lane | acc_lane | seq_lane;
  assign visited_view = (cycle_bank == BANK_TL) ? (seq_enter ? '0 : visited_tl)
      : (acc_enter ? '0 : visited_acc);

  always_comb begin
    visited_set = '0;
    buffer_base = buffer_count;
    for (int l = 0; l < LANES; l++) begin
      word[l] = stream_s0.lane[l].tap[TAP_W-1:SLOT_W];
      if (l == 0) begin
        prev_engaged[l] = ctl_s1[LANES-1].engaged && (bank_s1 == cycle_bank);
        prev_word[l]    = data_s1[LANES-1].word;
      end else begin
        prev_engaged[l] = engaged[l-1];
        prev_word[l]    = word[l-1];
      end
      start[l] = engaged[l] && (!prev_engaged[l] || prev_word[l] != word[l]);
      first[l] = start[l] && !visited_view[word[l]];
      update[l] = engaged[l] && stream_s0.lane[l].use_lag && !(trigg_lane[l] && stream_s0.hold)
          && !acc_quiet[l];
      if (start[l]) begin
        visited_set[word[l]] = 1'b1;
        buffer_base = buffer_base + 1'b1;
      end
      buffer[l] = buffer_base - 1'b1;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ctl_next[l].engaged = engaged[l] && !flush;
      ctl_next[l].update  = update[l] && !flush;
      ctl_next[l].start   = start[l] && !flush;
      ctl_next[l].first   = first[l] && !flush;
      data_next[l].trigg  = trigg_lane[l];
      data_next[l].word   = word[l];
      data_next[l].slot   = stream_s0.lane[l].tap[SLOT_W-1:0];
      data_next[l].buffer = buffer[l];
      data_next[l].tap    = stream_s0.lane[l].tap;
      if (trigg_lane[l]) begin
        data_next[l].raw_i = (CIR_W + 1)'(stream_s0.lane[l].eps);
        data_next[l].raw_q = stream_s0.lane[l].eps[TL_W-1] ? -(CIR_W + 1)'(stream_s0.lane[l].eps)
            : (CIR_W + 1)'(stream_s0.lane[l].eps);
      end else begin
        data_next[l].raw_i = (CIR_W + 1)'(stream_s0.lane[l].y.i >>> (acc_shift && !seq_cycle));
        data_next[l].raw_q = (CIR_W + 1)'(stream_s0.lane[l].y.q >>> (acc_shift && !seq_cycle));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited_acc  <= '0;
      visited_tl   <= '0;
      buffer_count <= '0;
    end else if (rx_start) begin
      visited_acc  <= '0;
      visited_tl   <= '0;
      buffer_count <= '0;
    end else if (running && valid_s0) begin
      buffer_count <= buffer_base;
      if (cycle_bank == BANK_TL) begin
        visited_tl <= visited_view | visited_set;
      end else begin
        visited_acc <= visited_view | visited_set;
      end
    end
  end

  // stage s1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      ctl_s1   <= '0;
    end else begin
      valid_s1 <= valid_s0 && !flush;
      ctl_s1   <= ctl_next;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      bank_s1 <= cycle_bank;
      seq_s1  <= seq_cycle;
      tag_s1  <= stream_s0.tag;
      sym_s1  <= stream_s0.sym;
      data_s1 <= data_next;
    end
  end

  // visit ends
  // a visit cut by a restart, the end of the trigg-leach pass or a gap is dropped
  always_comb begin
    for (int l = 0; l < LANES - 1; l++) begin
      end_s1[l] = ctl_s1[l].engaged && (!ctl_s1[l+1].engaged || ctl_s1[l+1].start);
    end
    end_s1[LANES-1] = ctl_s1[LANES-1].engaged && (!engaged[0] || start[0]) && !(!valid_s0
        || acc_restart || (bank_s1 == BANK_TL && !seq_s1 && stream_s0.framed));
  end

  // engine read, needed by at most one visit per cycle
  always_comb begin
    read_valid_s1 = 1'b0;
    read_word_s1  = '0;
    for (int l = 0; l < LANES; l++) begin
      if (ctl_s1[l].start && !ctl_s1[l].first) begin
        read_valid_s1 = 1'b1;
        read_word_s1  = data_s1[l].word;
      end
    end
  end

  assign read_bank_s1 = bank_s1;

  // stages s2 and s3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      ctl_s2   <= '0;
      ctl_s3   <= '0;
    end else begin
      valid_s2 <= valid_s1 && !flush;
      valid_s3 <= valid_s2 && !flush;
      for (int l = 0; l < LANES; l++) begin
        ctl_s2[l] <= flush ? '0 : ctl_s1[l];
        ctl_s3[l] <= flush ? '0 : ctl_s2[l];
      end

      // the straddled lane of tap p - 2 is known once the lane after it has arrived
      if (straddle_s1) begin
        ctl_s2[LANES-1].update <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      read_bank_s2 <= read_bank_s1;
    end
    if (valid_s1) begin
      tag_s2  <= tag_s1;
      sym_s2  <= sym_s1;
      data_s2 <= data_s1;
      for (int l = 0; l < LANES; l++) begin
        if (step_valid_s1[l]) begin
          data_s2[l].raw_i <= (CIR_W + 1)'($signed(step_i_s1[l]));
          data_s2[l].raw_q <= (CIR_W + 1)'($signed(step_q_s1[l]));
        end
      end
    end
    if (valid_s2) begin
      tag_s3  <= tag_s2;
      sym_s3  <= sym_s2;
      data_s3 <= data_s2;
    end
  end

  // word buffer load and update
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      capture_s2[l]        = ctl_s2[l].start;
      capture_buffer_s2[l] = data_s2[l].buffer;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int l = 0; l < LANES; l++) begin
        if (capture_s2[l] && capture_buffer_s2[l] == BUFFER_W'(b)) begin
          word_buffer[b] <= ctl_s2[l].first ? '0 : bank_rdata[read_bank_s2];
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (lane_write_s4[l] && lane_write_buffer_s4[l] == BUFFER_W'(b)) begin
          word_buffer[b][lane_write_slot_s4[l]] <= lane_write_value_s4[l];
        end
      end
    end
  end

  // stages s4 and s5: lane operators
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign old_s3[l] = word_buffer[data_s3[l].buffer][data_s3[l].slot];

    itc_cir_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (flush),
        .valid_s3       (valid_s3),
        .engaged_s3     (ctl_s3[l].engaged),
        .update_s3      (ctl_s3[l].update),
        .trigg_s3       (data_s3[l].trigg),
        .slot_s3        (data_s3[l].slot),
        .buffer_s3      (data_s3[l].buffer),
        .tap_s3         (data_s3[l].tap),
        .raw_i_s3       (data_s3[l].raw_i),
        .raw_q_s3       (data_s3[l].raw_q),
        .old_s3         (old_s3[l]),
        .rho_shift      (ctl_rx_cfg.acq.rho_shift),
        .write_s4       (lane_write_s4[l]),
        .write_slot_s4  (lane_write_slot_s4[l]),
        .write_buffer_s4(lane_write_buffer_s4[l]),
        .write_value_s4 (lane_write_value_s4[l]),
        .tl_s5          (tl_s5[l])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !flush;
      valid_s5 <= valid_s4 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      tag_s4 <= tag_s3;
      sym_s4 <= sym_s3;
    end
    if (valid_s4) begin
      tag_s5 <= tag_s4;
      sym_s5 <= sym_s4;
    end
  end

  assign cir_acq_tl.valid = valid_s5;
  assign cir_acq_tl.tag = tag_s5;
  assign cir_acq_tl.sym = sym_s5;
  assign cir_acq_tl.lane = tl_s5;

  // write schedule
  // a write that meets an engine read of its bank or a moved write goes on to s8 instead of s7,
  // and with visits of six or more lanes the bank is then free in s8
  assign write_defer = write_pipe[WRITE_STAGE].valid && (write_pipe[LATE_STAGE].valid
      || (read_valid_s1 && read_bank_s1 == write_pipe[WRITE_STAGE].bank));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pipe    <= '0;
      done_pipe     <= '0;
      seq_done_pipe <= '0;
    end else begin
      write_pipe[2] <= '0;
      for (int l = 0; l < LANES; l++) begin
        if (end_s1[l] && !flush) begin
          write_pipe[2].valid  <= 1'b1;
          write_pipe[2].bank   <= bank_s1;
          write_pipe[2].word   <= data_s1[l].word;
          write_pipe[2].buffer <= data_s1[l].buffer;
        end
      end
      for (int s = 3; s <= WRITE_STAGE; s++) begin
        write_pipe[s]       <= write_pipe[s-1];
        write_pipe[s].valid <= write_pipe[s-1].valid && !flush;
      end
      write_pipe[LATE_STAGE]       <= write_pipe[WRITE_STAGE];
      write_pipe[LATE_STAGE].valid <= write_defer && !flush;
      done_pipe[1]                 <= running && acc_complete && !flush;
      seq_done_pipe[1]             <= seq_end && !flush;
      for (int s = 2; s <= DONE_STAGE; s++) begin
        done_pipe[s] <= done_pipe[s-1] && !flush;
        seq_done_pipe[s] <= seq_done_pipe[s-1] && !flush;
      end
    end
  end

  assign write_data = word_buffer[write_pipe[LATE_STAGE].valid ? write_pipe[LATE_STAGE].buffer
      : write_pipe[WRITE_STAGE].buffer];

  // bank ports
  assign apb_take = ctl_cir_rd.req && !running && !ctl_rx_cmd.start;

  always_comb begin
    for (int b = 0; b < CIR_BANKS; b++) begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = '0;
      if (write_pipe[LATE_STAGE].valid && write_pipe[LATE_STAGE].bank == b[0]) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = write_pipe[LATE_STAGE].word;
      end else if (write_pipe[WRITE_STAGE].valid && !write_defer
          && write_pipe[WRITE_STAGE].bank == b[0]) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = write_pipe[WRITE_STAGE].word;
      end else if (read_valid_s1 && read_bank_s1 == b[0]) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = read_word_s1;
      end else if (fpd_cir_rd.req && fpd_cir_rd.bank == b[0]) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = fpd_cir_rd.addr;
      end else if (apb_take && ctl_cir_rd.bank == b[0]) begin
        bank_en[b]   = 1'b1;
        bank_addr[b] = ctl_cir_rd.tap[TAP_W-1:SLOT_W];
      end
    end
  end

  for (genvar b = 0; b < CIR_BANKS; b++) begin : g_bank
    itc_cir_bank u_bank (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(write_data),
        .rdata(bank_rdata[b])
    );
  end

  // first-path and apb read ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fpd_valid_s1 <= 1'b0;
      apb_valid_s1 <= 1'b0;
      apb_err_s1   <= 1'b0;
      fpd_valid_s2 <= 1'b0;
      apb_valid_s2 <= 1'b0;
      apb_err_s2   <= 1'b0;
    end else begin
      fpd_valid_s1 <= fpd_cir_rd.req;
      apb_valid_s1 <= ctl_cir_rd.req;
      apb_err_s1   <= ctl_cir_rd.req && !apb_take;
      fpd_valid_s2 <= fpd_valid_s1;
      apb_valid_s2 <= apb_valid_s1;
      apb_err_s2   <= apb_valid_s1 && apb_err_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (fpd_cir_rd.req) begin
      fpd_bank_s1 <= fpd_cir_rd.bank;
    end
    if (ctl_cir_rd.req) begin
      apb_bank_s1 <= ctl_cir_rd.bank;
      apb_slot_s1 <= ctl_cir_rd.tap[SLOT_W-1:0];
      apb_imag_s1 <= ctl_cir_rd.imag;
    end
    if (fpd_valid_s1) begin
      fpd_data_s2 <= bank_rdata[fpd_bank_s1];
    end
    if (apb_valid_s1) begin
      if (apb_err_s1) begin
        apb_data_s2 <= '0;
      end else begin
        apb_data_s2 <= apb_imag_s1 ? {{(APB_DATA_W - CIR_W) {apb_value.q[CIR_W-1]}}, apb_value.q}
            : {{(APB_DATA_W - CIR_W) {apb_value.i[CIR_W-1]}}, apb_value.i};
      end
    end
  end

  assign apb_value = bank_rdata[apb_bank_s1][apb_slot_s1];

  assign cir_fpd_rd.valid = fpd_valid_s2;
  assign cir_fpd_rd.data = fpd_data_s2;
  assign cir_ctl_rd.valid = apb_valid_s2;
  assign cir_ctl_rd.err = apb_err_s2;
  assign cir_ctl_rd.data = apb_data_s2;

  // status
  assign cir_rxin_lock = lock;

  always_comb begin
    cir_unit_status.acc_done  = done_pipe[DONE_STAGE];
    cir_unit_status.sts_done  = seq_done_pipe[DONE_STAGE];
    cir_unit_status.lock      = lock;
    cir_unit_status.owned     = running;
    cir_unit_status.acc_count = acc_count;
    cir_unit_status.last_sym  = last_sym;
    cir_unit_status.final_sym = final_sym;
  end

endmodule
