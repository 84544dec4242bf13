module itc_tx
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tb_t  ctl_unit_tb,
    input cmd_t ctl_tx_cmd,

    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_cfg_t     ctl_tx_cfg,
    input  sts_code_t   sts_tx_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tx_buf_rsp_t ctl_tx_buf,
    output logic        tx_sts_take,
    output tx_buf_req_t tx_ctl_buf,

    output logic       [ LANES-1:0] tx_pulse_pos,
    output logic       [ LANES-1:0] tx_pulse_neg,
    output logic       [FINE_W-1:0] tx_fine_delay,
    output logic                    rf_tx_on,
    output tx_status_t              tx_ctl_status
);

  localparam int unsigned CHIP_UNITS = CHIP_NS * UNITS_PER_NS;
  localparam int unsigned LEAD_UNITS = TB_STEP * TX_LEAD_CYCLES;
  localparam int unsigned SYMBOLS_W = NPRE_W + 1;
  localparam int unsigned FRAME_CHIPS_W = CODE_LEN_W + SYMBOLS_W;
  localparam int unsigned PATTERN_INDEX_W = $clog2(SFD_LEN_MAX);

  // the decision sees tb_time two cycles late, and the sequencer starts one cycle after
  // it behind a slot register, so the phase count starts this many slots early
  localparam int unsigned PHASE_START = LANES * (TX_LEAD_CYCLES - 4);

  // slots to the next pulse, up to the payload gap plus half a symbol
  localparam int unsigned PHASE_W = PAY_GAP_W + 2;
  localparam int unsigned SEQUENCE_NS_W = STS_BLOCKS_W + CODE_LEN_W + 3;
  localparam int unsigned REST_W = PAY_SYM_W + 1;
  localparam int unsigned BURST_INDEX_W = BURST_W - 1;

  localparam tb_t TB_STEP_TIME = tb_t'(TB_STEP);
  localparam tb_t LEAD_TIME = tb_t'(LEAD_UNITS);

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_LOAD   = 3'd1,
    STATE_PREP   = 3'd2,
    STATE_WAIT   = 3'd3,
    STATE_SEND   = 3'd4,
    STATE_FINISH = 3'd5
  } state_e;

  typedef enum logic [2:0] {
    SECTION_PREAMBLE = 3'd0,
    SECTION_PATTERN  = 3'd1,
    SECTION_SEQUENCE = 3'd2,
    SECTION_PAYLOAD  = 3'd3,
    SECTION_END      = 3'd4
  } section_e;

  state_e                       state;
  state_e                       state_next;

  logic                         start_accept;
  logic                         command_abort;

  // arming pipeline
  tb_t                          time_at_s1;
  logic                         immediate_s1;
  logic     [   CODE_LEN_W-1:0] first_chip_s1;
  logic     [    SYMBOLS_W-1:0] symbols_s1;
  tb_t                          chip0_time_s2;
  tb_t                          target_s2;
  logic     [FRAME_CHIPS_W-1:0] frame_chips_s2;
  logic     [SEQUENCE_NS_W-1:0] sequence_ns_s2;
  logic     [       REST_W-1:0] burst_rest_s2;
  tb_t                          remaining_s3;
  tb_t                          distance;
  logic                         behind_s3;
  tb_t                          marker_s3;
  logic     [      PHASE_W-1:0] gap_rest_s3;

  logic     [ CODE_LEN_MAX-1:0] code_plus;
  logic     [ CODE_LEN_MAX-1:0] code_minus;
  logic     [   CODE_LEN_W-1:0] first_chip;
  tb_t                          first_chip_offset;

  logic                         remaining_late;
  logic                         remaining_fire;
  logic                         fire;
  logic                         frame_late;

  // pulse sequencer
  logic     [      PHASE_W-1:0] phase;
  logic     [      PHASE_W-1:0] delta;
  logic     [      PHASE_W-1:0] delta_base;
  logic                         delta_add_half;
  logic                         delta_sub_half;
  logic     [    PAY_SYM_W-2:0] half_ns;
  logic     [   CODE_LEN_W-1:0] chip_index;
  logic     [       NPRE_W-1:0] symbol;
  logic     [BURST_INDEX_W-1:0] pulse_index;
  section_e                     section;
  section_e                     section_following;
  logic                         has_sequence;
  logic                         has_payload;
  logic                         emit;
  logic                         emit_pulse;
  logic                         emit_chip;
  logic                         end_emit;
  logic                         last_chip;
  logic                         last_symbol;
  logic                         section_done;
  logic                         burst_end;
  logic                         enter_payload;
  logic                         symbol_shift;
  logic                         take_next;
  logic                         sign_plus;
  logic                         sign_minus;
  logic                         code_chip_plus;
  logic                         code_chip_minus;
  logic                         chip_plus;
  logic                         chip_minus;
  logic                         pulse_plus;
  logic                         pulse_minus;
  logic     [        LANES-1:0] lane_select;

  // sequence code and payload symbols
  logic                         take;
  logic     [ CODE_LEN_MAX-1:0] sequence_neg;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the checker only
  logic                         symbol_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         symbol_half;
  logic                         symbol_negate;
  logic                         symbol_last;
  logic                         current_half;
  logic                         current_negate;
  logic                         current_last;

  // status
  logic                         frame_done;
  logic                         status_busy;
  logic                         status_done;
  logic                         status_late;
  tb_t                          status_timestamp;
  tb_t                          status_marker_time;

  assign command_abort = ctl_tx_cmd.abort;
  assign start_accept  = ctl_tx_cmd.start && !command_abort && state == STATE_IDLE;

  assign has_sequence  = ctl_tx_cfg.sts.blocks != '0;
  assign has_payload   = ctl_tx_cfg.pay.sym_ns != '0;
  assign half_ns       = ctl_tx_cfg.pay.sym_ns[PAY_SYM_W-1:1];

  // ternary code chips
  always_comb begin
    for (int k = 0; k < CODE_LEN_MAX; k++) begin
      code_plus[k]  = ctl_tx_cfg.code.pos[k] && !ctl_tx_cfg.code.neg[k];
      code_minus[k] = ctl_tx_cfg.code.neg[k] && !ctl_tx_cfg.code.pos[k];
    end
  end

  always_comb begin
    first_chip = '0;
    for (int k = CODE_LEN_MAX - 1; k >= 0; k--) begin
      if ((code_plus[k] || code_minus[k]) && CODE_LEN_W'(k) < ctl_tx_cfg.code.len) begin
        first_chip = CODE_LEN_W'(k);
      end
    end
  end

  // command capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      immediate_s1 <= 1'b0;
    end else if (start_accept) begin
      immediate_s1 <= ctl_tx_cmd.when != WHEN_TIME;
    end
  end

  always_ff @(posedge clk) begin
    if (start_accept) begin
      time_at_s1    <= ctl_tx_cmd.time_at;
      first_chip_s1 <= first_chip;
      symbols_s1    <= SYMBOLS_W'(ctl_tx_cfg.npre) + SYMBOLS_W'(ctl_tx_cfg.sfd.len);
    end
  end

  // chip-0 time and comparison target
  assign first_chip_offset = tb_t'(first_chip_s1) * tb_t'(CHIP_UNITS);

  always_ff @(posedge clk) begin
    if (state == STATE_LOAD) begin
      if (immediate_s1) begin
        chip0_time_s2 <= ctl_unit_tb + TB_STEP_TIME + LEAD_TIME;
        target_s2     <= ctl_unit_tb + TB_STEP_TIME;
      end else begin
        chip0_time_s2 <= time_at_s1 - first_chip_offset;
        target_s2     <= time_at_s1 - (first_chip_offset + LEAD_TIME);
      end
      frame_chips_s2 <= FRAME_CHIPS_W'(ctl_tx_cfg.code.len) * FRAME_CHIPS_W'(symbols_s1);
      sequence_ns_s2 <= (SEQUENCE_NS_W'(ctl_tx_cfg.sts.blocks) * SEQUENCE_NS_W'(ctl_tx_cfg.code.len))
          << 3;
      burst_rest_s2 <= REST_W'(ctl_tx_cfg.pay.sym_ns)
          - (REST_W'(ctl_tx_cfg.pay.burst - BURST_W'(1)) << 3);
    end
  end

  // time left before the lead, and the marker
  // the signed read of S - now decides alone near half a wrap, where the lead offset would flip the
  // sign
  assign distance = chip0_time_s2 - ctl_unit_tb;

  always_ff @(posedge clk) begin
    if (state == STATE_PREP || state == STATE_WAIT) begin
      remaining_s3 <= target_s2 - ctl_unit_tb;
      behind_s3    <= distance[TB_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_PREP) begin
      marker_s3 <= chip0_time_s2 + tb_t'(frame_chips_s2) * tb_t'(CHIP_UNITS);
      gap_rest_s3 <= PHASE_W'(ctl_tx_cfg.pay.gap_ns) + PHASE_W'(CHIP_NS) - PHASE_W'(sequence_ns_s2);
    end
  end

  assign remaining_late = remaining_s3[TB_W-1] || behind_s3;
  assign remaining_fire = !remaining_late && remaining_s3 < TB_STEP_TIME;
  assign fire = state == STATE_WAIT && remaining_fire && !command_abort;
  assign frame_late = state == STATE_WAIT && remaining_late && !command_abort;

  // pulse sequencer
  assign emit = state == STATE_SEND && phase < PHASE_W'(LANES);
  assign end_emit = emit && section == SECTION_END;
  assign emit_pulse = emit && section != SECTION_END;
  assign emit_chip = emit_pulse && section != SECTION_PAYLOAD;
  assign last_chip = chip_index == ctl_tx_cfg.code.len - CODE_LEN_W'(1);

  always_comb begin
    last_symbol = 1'b0;
    section_following = SECTION_END;
    case (section)
      SECTION_PREAMBLE: begin
        last_symbol = symbol == ctl_tx_cfg.npre - NPRE_W'(1);
        section_following = SECTION_PATTERN;
      end
      SECTION_PATTERN: begin
        last_symbol = symbol == NPRE_W'(ctl_tx_cfg.sfd.len) - NPRE_W'(1);
        if (has_sequence) begin
          section_following = SECTION_SEQUENCE;
        end else if (has_payload) begin
          section_following = SECTION_PAYLOAD;
        end else begin
          section_following = SECTION_END;
        end
      end
      SECTION_SEQUENCE: begin
        last_symbol = symbol == NPRE_W'(ctl_tx_cfg.sts.blocks) - NPRE_W'(1);
        section_following = has_payload ? SECTION_PAYLOAD : SECTION_END;
      end
      default: begin
        last_symbol = 1'b0;
        section_following = SECTION_END;
      end
    endcase
  end

  assign section_done = emit_chip && last_chip && last_symbol;
  assign burst_end = emit_pulse && section == SECTION_PAYLOAD
                  && pulse_index == BURST_INDEX_W'(ctl_tx_cfg.pay.burst - BURST_W'(1));
  assign enter_payload = section_done && section_following == SECTION_PAYLOAD;
  assign symbol_shift = enter_payload || (burst_end && !current_last);
  assign take_next = emit_chip && last_chip
                  && ((section == SECTION_PATTERN && last_symbol && has_sequence)
                      || (section == SECTION_SEQUENCE && !last_symbol));

  // ns to the next event
  always_comb begin
    delta_base     = PHASE_W'(CHIP_NS);
    delta_add_half = 1'b0;
    delta_sub_half = 1'b0;
    if (enter_payload) begin
      delta_base     = gap_rest_s3;
      delta_add_half = symbol_half;
    end else if (burst_end) begin
      delta_base     = PHASE_W'($signed(burst_rest_s2));
      delta_add_half = !current_last && symbol_half;
      delta_sub_half = current_half;
    end
  end

  assign delta = delta_base + (delta_add_half ? PHASE_W'(half_ns) : '0)
               - (delta_sub_half ? PHASE_W'(half_ns) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else if (fire) begin
      phase <= PHASE_W'(PHASE_START) + PHASE_W'(remaining_s3[UNIT_SHIFT+LANE_W-1:UNIT_SHIFT]);
    end else if (state == STATE_SEND) begin
      if (emit) begin
        phase <= phase + delta - PHASE_W'(LANES);
      end else begin
        phase <= phase - PHASE_W'(LANES);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chip_index  <= '0;
      symbol      <= '0;
      pulse_index <= '0;
      section     <= SECTION_PREAMBLE;
    end else if (fire) begin
      chip_index  <= '0;
      symbol      <= '0;
      pulse_index <= '0;
      section     <= SECTION_PREAMBLE;
    end else if (emit_chip) begin
      if (last_chip) begin
        chip_index <= '0;
        if (last_symbol) begin
          symbol  <= '0;
          section <= section_following;
        end else begin
          symbol <= symbol + NPRE_W'(1);
        end
      end else begin
        chip_index <= chip_index + CODE_LEN_W'(1);
      end
    end else if (emit_pulse) begin
      if (burst_end) begin
        pulse_index <= '0;
        if (current_last) begin
          section <= SECTION_END;
        end
      end else begin
        pulse_index <= pulse_index + BURST_INDEX_W'(1);
      end
    end
  end

  // sequence code, loaded in the cycle after the last chip before its block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take <= 1'b0;
    end else begin
      take <= take_next && !command_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      sequence_neg <= sts_tx_code.neg;
    end
  end

  assign tx_sts_take = take;

  // payload symbols
  itc_tx_enc u_enc (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_accept && has_payload),
      .abort        (command_abort || frame_late),
      .bytes        (ctl_tx_cfg.pay.bytes),
      .tx_ctl_buf   (tx_ctl_buf),
      .ctl_tx_buf   (ctl_tx_buf),
      .consume      (symbol_shift),
      .symbol_valid (symbol_valid),
      .symbol_half  (symbol_half),
      .symbol_negate(symbol_negate),
      .symbol_last  (symbol_last)
  );

  always_ff @(posedge clk) begin
    if (symbol_shift) begin
      current_half   <= symbol_half;
      current_negate <= symbol_negate;
      current_last   <= symbol_last;
    end
  end

  // pulse value and lane
  always_comb begin
    if (section == SECTION_PATTERN) begin
      sign_plus  = ctl_tx_cfg.sfd.pos[symbol[PATTERN_INDEX_W-1:0]]
                   && !ctl_tx_cfg.sfd.neg[symbol[PATTERN_INDEX_W-1:0]];
      sign_minus = ctl_tx_cfg.sfd.neg[symbol[PATTERN_INDEX_W-1:0]]
                   && !ctl_tx_cfg.sfd.pos[symbol[PATTERN_INDEX_W-1:0]];
    end else begin
      sign_plus  = 1'b1;
      sign_minus = 1'b0;
    end
  end

  assign code_chip_plus = code_plus[chip_index];
  assign code_chip_minus = code_minus[chip_index];
  assign chip_plus = (sign_plus && code_chip_plus) || (sign_minus && code_chip_minus);
  assign chip_minus = (sign_plus && code_chip_minus) || (sign_minus && code_chip_plus);

  always_comb begin
    case (section)
      SECTION_SEQUENCE: begin
        pulse_minus = sequence_neg[chip_index];
        pulse_plus  = !pulse_minus;
      end
      SECTION_PAYLOAD: begin
        pulse_minus = ctl_tx_cfg.pay.burst_code[pulse_index] ^ current_negate;
        pulse_plus  = !pulse_minus;
      end
      default: begin
        pulse_plus  = chip_plus;
        pulse_minus = chip_minus;
      end
    endcase
  end

  always_comb begin
    lane_select = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_select[lane] = phase == PHASE_W'(lane);
    end
  end

  // port registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_pulse_pos <= '0;
      tx_pulse_neg <= '0;
    end else if (command_abort || !emit_pulse) begin
      tx_pulse_pos <= '0;
      tx_pulse_neg <= '0;
    end else begin
      tx_pulse_pos <= pulse_plus ? lane_select : '0;
      tx_pulse_neg <= pulse_minus ? lane_select : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_fine_delay <= '0;
    end else if (fire) begin
      tx_fine_delay <= remaining_s3[FINE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rf_tx_on <= 1'b0;
    end else begin
      rf_tx_on <= !command_abort && (fire || state == STATE_SEND);
    end
  end

  // operation state
  always_comb begin
    state_next = state;
    case (state)
      STATE_IDLE: begin
        if (start_accept) begin
          state_next = STATE_LOAD;
        end
      end
      STATE_LOAD: begin
        state_next = STATE_PREP;
      end
      STATE_PREP: begin
        state_next = STATE_WAIT;
      end
      STATE_WAIT: begin
        if (remaining_late) begin
          state_next = STATE_IDLE;
        end else if (remaining_fire) begin
          state_next = STATE_SEND;
        end
      end
      STATE_SEND: begin
        if (end_emit) begin
          state_next = STATE_FINISH;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
    if (command_abort) begin
      state_next = STATE_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else begin
      state <= state_next;
    end
  end

  // status
  assign frame_done = state == STATE_FINISH && !command_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_busy <= 1'b0;
      status_done <= 1'b0;
      status_late <= 1'b0;
    end else begin
      status_busy <= state_next != STATE_IDLE;
      status_done <= frame_done;
      status_late <= frame_late;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_timestamp   <= '0;
      status_marker_time <= '0;
    end else if (frame_done) begin
      status_timestamp   <= marker_s3 + tb_t'(ctl_tx_cfg.ant_delay);
      status_marker_time <= marker_s3;
    end
  end

  // the timestamp refers to the marker and reports with done at the end of the frame
  assign tx_ctl_status.busy        = status_busy;
  assign tx_ctl_status.done        = status_done;
  assign tx_ctl_status.late        = status_late;
  assign tx_ctl_status.ts_valid    = status_done;
  assign tx_ctl_status.timestamp   = status_timestamp;
  assign tx_ctl_status.marker_time = status_marker_time;

endmodule
