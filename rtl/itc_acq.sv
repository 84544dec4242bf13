module itc_acq
  import itc_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only some fields are read
    input  rx_cfg_t        ctl_rx_cfg,
    input  cmd_t           ctl_rx_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  trk_stream_t    trk_acq_stream,
    input  cir_tl_stream_t cir_acq_tl,
    input  led_phase_t     led_acq_phase,
    input  logic           sfd_acq_match,
    input  sts_code_t      sts_acq_code,
    output logic           acq_sts_take,
    output acq_stream_t    acq_unit_stream,
    output acq_detect_t    acq_trk_detect
);

  localparam int unsigned SPAN_W = TAP_W;
  localparam int unsigned WARM_W = $bits(ctl_rx_cfg.acq.warmup) + TAP_W;
  localparam int unsigned SYM_UNITS_W = TAP_W + UNIT_SHIFT;
  localparam int unsigned CHIP_SHIFT = $clog2(CHIP_NS);
  localparam int unsigned SCALE_W = 3;
  localparam int unsigned SEQ_LEN_MIN = 16;
  localparam int unsigned TAP_ADVANCE_W = 3;

  typedef logic [CODE_LEN_MAX-1:0] code_vec_t;

  logic                                           active;
  logic                                           take;
  logic                                           pipe_en;
  logic                                           flush;
  logic                                           gclk;

  logic        [  CODE_LEN_W-1:0]                 code_len;
  code_vec_t                                      plus_rev;
  code_vec_t                                      minus_rev;
  code_vec_t                                      coef_plus_next;
  code_vec_t                                      coef_minus_next;
  logic        [  CODE_LEN_W-1:0]                 n_minus_next;
  logic        [             1:0]                 align_next;

  code_vec_t                                      coef_plus;
  code_vec_t                                      coef_minus;
  logic        [  CODE_LEN_W-1:0]                 n_minus;
  logic        [             1:0]                 align;
  logic        [      SPAN_W-1:0]                 span_len;
  logic        [  CODE_LEN_W-1:0]                 flag_slot;
  tb_t                                            tag_offset;
  tap_t                                           sym_taps;
  logic        [ SYM_UNITS_W-1:0]                 sym_units;
  logic        [      WARM_W-1:0]                 warm_lags;
  logic        [     SCALE_W-1:0]                 eps_scale;
  logic                                           seq_enable;
  logic        [STS_BLOCKS_W-1:0]                 blocks;
  tap_t                                           switch_tap;
  logic                                           late_start;
  tap_t                                           peak_tap;
  logic        [  CODE_LEN_W-1:0]                 seq_len;
  logic signed [         TAP_W:0]                 switch_offset;

  logic        [       LANES-1:0]                 use_lag_e1;
  logic        [       LANES-1:0]                 sym_start_e1;
  logic        [       LANES-1:0]                 skip_s3;
  logic        [       LANES-1:0]                 sts_e0;
  logic        [       LANES-1:0]                 sts_first_e0;
  logic        [       LANES-1:0]                 staged_e0;
  code_vec_t                                      cur_plus;
  code_vec_t                                      cur_minus;
  logic        [  CODE_LEN_W-1:0]                 cur_n_minus;
  code_vec_t                                      staged_plus;
  code_vec_t                                      staged_minus;
  logic        [  CODE_LEN_W-1:0]                 staged_n_minus;
  code_vec_t   [       LANES-1:0]                 tree_plus;
  code_vec_t   [       LANES-1:0]                 tree_minus;
  logic        [       LANES-1:0][CODE_LEN_W-1:0] tree_n_minus;

  acq_stream_t                                    corr_s3;
  acq_stream_t                                    stream_s4;
  acq_stream_t                                    stream_s5;
  acq_stream_t                                    stream_s6;
  acq_stream_t                                    stream_s7;
  acq_stream_t                                    data_s4;
  acq_stream_t                                    data_s5;
  acq_stream_t                                    data_s6;
  acq_stream_t                                    data_s7;
  logic                                           valid_s4;
  logic                                           valid_s5;
  logic                                           valid_s6;
  logic                                           valid_s7;
  acq_stream_t                                    stream_next;

  logic                                           tap_started;
  logic                                           sym_seen;
  tap_t                                           tap_next;
  sym_t                                           sym_last;
  logic                                           tap_started_next;
  logic                                           sym_seen_next;
  tap_t                                           tap_next_next;
  sym_t                                           sym_last_next;

  logic signed [       LANES-1:0][      TL_W-1:0] eps_s7;
  logic                                           arm_valid;
  tb_t                                            arm_time;
  logic                                           lag_sent;

  tap_t                                           switch_tap_next;

  // statistic scale G = max(0, ceil(log2(L^2)) - 8)
  function automatic logic [SCALE_W-1:0] eps_scale_of(input logic [CODE_LEN_W-1:0] len);
    if (len > CODE_LEN_W'(90)) return SCALE_W'(6);
    if (len > CODE_LEN_W'(64)) return SCALE_W'(5);
    if (len > CODE_LEN_W'(45)) return SCALE_W'(4);
    if (len > CODE_LEN_W'(32)) return SCALE_W'(3);
    if (len > CODE_LEN_W'(22)) return SCALE_W'(2);
    if (len > CODE_LEN_W'(16)) return SCALE_W'(1);
    return '0;
  endfunction

  function automatic logic [1:0] mod3(input logic [CODE_LEN_W-1:0] value);
    logic [2:0] rest;
    rest = '0;
    for (int b = CODE_LEN_W - 1; b >= 0; b--) begin
      rest = {rest[1:0], value[b]};
      if (rest >= 3'd3) rest = rest - 3'd3;
    end
    return rest[1:0];
  endfunction

  // operation state
  assign take    = active & ~ctl_rx_cmd.start & ~ctl_rx_cmd.abort;
  assign pipe_en = ctl_rx_cmd.start | active;
  assign flush   = ctl_rx_cmd.start | ctl_rx_cmd.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (flush) begin
      active <= ~ctl_rx_cmd.abort;
    end
  end

  // the datapath registers run on a gated clock, because they load only from start to abort
  itc_clk_gate u_clk_gate (
      .clk   (clk),
      .enable(pipe_en),
      .gclk  (gclk)
  );

  // slot s holds chip L - 1 - s
  assign code_len = ctl_rx_cfg.code.len;

  always_comb begin
    code_vec_t plus_chip;
    code_vec_t minus_chip;
    plus_chip  = ctl_rx_cfg.code.pos & ~ctl_rx_cfg.code.neg;
    minus_chip = ctl_rx_cfg.code.neg & ~ctl_rx_cfg.code.pos;
    for (int s = 0; s < CODE_LEN_MAX; s++) begin
      plus_rev[s]  = plus_chip[CODE_LEN_MAX-1-s];
      minus_rev[s] = minus_chip[CODE_LEN_MAX-1-s];
    end
    coef_plus_next = plus_rev >> (CODE_LEN_W'(CODE_LEN_MAX) - code_len);
    coef_minus_next = minus_rev >> (CODE_LEN_W'(CODE_LEN_MAX) - code_len);
    n_minus_next = '0;
    for (int s = 0; s < CODE_LEN_MAX; s++) begin
      n_minus_next = n_minus_next + CODE_LEN_W'(coef_minus_next[s]);
    end
    align_next = mod3(code_len - 1'b1);
  end

  // the derived values follow the configuration while idle (and in reset) and reload at a start
  // without an abort, because the configuration is stable from the cycle before start
  always_ff @(posedge clk) begin
    if (!active || ctl_rx_cmd.start) begin
      coef_plus <= coef_plus_next;
      coef_minus <= coef_minus_next;
      n_minus <= n_minus_next;
      align <= align_next;
      span_len <= SPAN_W'({code_len - 1'b1, CHIP_SHIFT'(0)}) + SPAN_W'(LANES);
      flag_slot <= code_len - 1'b1;
      tag_offset <= tb_t'({
        SPAN_W'({code_len - 1'b1, CHIP_SHIFT'(0)}) + SPAN_W'(align_next), UNIT_SHIFT'(0)
      });
      sym_taps <= tap_t'({code_len, CHIP_SHIFT'(0)});
      sym_units <= SYM_UNITS_W'({code_len, CHIP_SHIFT'(0), UNIT_SHIFT'(0)});
      warm_lags <= ctl_rx_cfg.acq.warmup * tap_t'({code_len, CHIP_SHIFT'(0)});
      eps_scale <= eps_scale_of(code_len);
      seq_enable <= ctl_rx_cfg.sts.blocks != '0 && code_len >= CODE_LEN_W'(SEQ_LEN_MIN);
      blocks <= ctl_rx_cfg.sts.blocks;
      switch_tap <= switch_tap_next;
      late_start <= !switch_offset[TAP_W];
      peak_tap <= ctl_rx_cfg.cir.peak_tap;
      seq_len <= code_len;
    end
  end

  // switch tap p - N/2, rounded down to a cir word modulo N
  assign switch_offset = signed'({1'b0, ctl_rx_cfg.cir.peak_tap}) - signed'((TAP_W + 1)'({
    code_len, (CHIP_SHIFT - 1)'(0)
  }));

  always_comb begin
    logic [TAP_W:0] word_start;
    word_start = {switch_offset[TAP_W:CHIP_SHIFT], CHIP_SHIFT'(0)};
    if (switch_offset[TAP_W]) begin
      word_start = word_start + (TAP_W + 1)'({code_len, CHIP_SHIFT'(0)});
    end
    switch_tap_next = word_start[TAP_W-1:0];
  end

  // sequence block codes
  itc_acq_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe_en       (pipe_en),
      .flush         (flush),
      .seq_enable    (seq_enable),
      .blocks        (blocks),
      .switch_tap    (switch_tap),
      .late_start    (late_start),
      .peak_tap      (peak_tap),
      .sym_taps      (sym_taps),
      .code_len      (seq_len),
      .use_lag_e1    (use_lag_e1),
      .sym_start_e1  (sym_start_e1),
      .sfd_acq_match (sfd_acq_match),
      .sts_acq_code  (sts_acq_code),
      .sts_e0        (sts_e0),
      .sts_first_e0  (sts_first_e0),
      .staged_e0     (staged_e0),
      .cur_plus      (cur_plus),
      .cur_minus     (cur_minus),
      .cur_n_minus   (cur_n_minus),
      .staged_plus   (staged_plus),
      .staged_minus  (staged_minus),
      .staged_n_minus(staged_n_minus),
      .acq_sts_take  (acq_sts_take)
  );

  // coefficient set per tree
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      if (!sts_e0[j]) begin
        tree_plus[j]    = coef_plus;
        tree_minus[j]   = coef_minus;
        tree_n_minus[j] = n_minus;
      end else if (staged_e0[j]) begin
        tree_plus[j]    = staged_plus;
        tree_minus[j]   = staged_minus;
        tree_n_minus[j] = staged_n_minus;
      end else begin
        tree_plus[j]    = cur_plus;
        tree_minus[j]   = cur_minus;
        tree_n_minus[j] = cur_n_minus;
      end
    end
  end

  // correlator
  itc_acq_corr #(
      .SPAN_W(SPAN_W)
  ) u_corr (
      .clk           (clk),
      .gclk          (gclk),
      .rst_n         (rst_n),
      .take          (take),
      .pipe_en       (pipe_en),
      .start         (ctl_rx_cmd.start),
      .flush         (flush),
      .align         (align),
      .span_len      (span_len),
      .flag_slot     (flag_slot),
      .tag_offset    (tag_offset),
      .trk_acq_stream(trk_acq_stream),
      .coef_plus     (tree_plus),
      .coef_minus    (tree_minus),
      .n_minus       (tree_n_minus),
      .sts_e0        (sts_e0),
      .sts_first_e0  (sts_first_e0),
      .use_lag_e1    (use_lag_e1),
      .sym_start_e1  (sym_start_e1),
      .skip_s3       (skip_s3),
      .corr_s3       (corr_s3)
  );

  // tap and symbol numbers
  function automatic tap_t tap_wrap(input tap_t origin, input logic [TAP_ADVANCE_W-1:0] advance,
                                    input tap_t taps);
    logic [TAP_W:0] sum;
    sum = {1'b0, origin} + (TAP_W + 1)'(advance);
    if (sum >= {1'b0, taps}) begin
      sum = sum - {1'b0, taps};
    end
    return sum[TAP_W-1:0];
  endfunction

  // each tap is the origin plus a short count (every lane adds at most two), which keeps
  // the three lanes to one wide add each
  always_comb begin
    tap_t origin;
    logic [TAP_ADVANCE_W-1:0] advance;
    sym_t sym;
    logic seen;
    logic go;

    go = tap_started | corr_s3.valid;
    origin = tap_next;
    advance = '0;
    sym = sym_last;
    seen = sym_seen;
    stream_next = corr_s3;
    for (int k = 0; k < LANES; k++) begin
      logic skip;
      skip = skip_s3[k] && corr_s3.valid;
      if (corr_s3.lane[k].sym_start) begin
        origin  = '0;
        advance = TAP_ADVANCE_W'(skip);
        sym     = sym + 1'b1;
        seen    = 1'b1;
      end else begin
        advance = advance + TAP_ADVANCE_W'(seen && skip);
      end
      stream_next.lane[k].tap = go ? tap_wrap(origin, advance, sym_taps) : '0;
      if (k == 0) begin
        stream_next.sym = sym;
      end
      advance = advance + TAP_ADVANCE_W'(seen ? corr_s3.lane[k].use_lag : 1'b1);
    end
    tap_started_next = go;
    sym_seen_next    = seen;
    tap_next_next    = go ? tap_wrap(origin, advance, sym_taps) : '0;
    sym_last_next    = sym;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_started <= 1'b0;
      sym_seen    <= 1'b0;
      tap_next    <= '0;
      sym_last    <= '1;
    end else if (flush) begin
      tap_started <= 1'b0;
      sym_seen    <= 1'b0;
      tap_next    <= '0;
      sym_last    <= '1;
    end else if (pipe_en) begin
      tap_started <= tap_started_next;
      sym_seen    <= sym_seen_next;
      tap_next    <= tap_next_next;
      sym_last    <= sym_last_next;
    end
  end

  // output stream stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else if (flush) begin
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else if (pipe_en) begin
      valid_s4 <= stream_next.valid;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  // the labels are reset, because they reach the port beside valid
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      data_s4 <= '0;
      data_s5 <= '0;
      data_s6 <= '0;
      data_s7 <= '0;
    end else begin
      data_s4 <= stream_next;
      data_s5 <= stream_s4;
      data_s6 <= stream_s5;
      data_s7 <= stream_s6;
    end
  end

  always_comb begin
    stream_s4       = data_s4;
    stream_s4.valid = valid_s4;
    stream_s5       = data_s5;
    stream_s5.valid = valid_s5;
    stream_s6       = data_s6;
    stream_s6.valid = valid_s6;
    stream_s7       = data_s7;
    stream_s7.valid = valid_s7;
  end

  // statistic
  itc_acq_stat #(
      .WARM_W (WARM_W),
      .SCALE_W(SCALE_W)
  ) u_stat (
      .clk      (clk),
      .gclk     (gclk),
      .rst_n    (rst_n),
      .pipe_en  (pipe_en),
      .flush    (flush),
      .acq_cfg  (ctl_rx_cfg.acq),
      .warm_lags(warm_lags),
      .eps_scale(eps_scale),
      .corr_s3  (corr_s3),
      .stream_s5(stream_s5),
      .eps_s7   (eps_s7),
      .arm_valid(arm_valid),
      .arm_time (arm_time)
  );

  always_comb begin
    acq_unit_stream = stream_s7;
    for (int k = 0; k < LANES; k++) begin
      acq_unit_stream.lane[k].use_lag   = stream_s7.lane[k].use_lag & stream_s7.valid;
      acq_unit_stream.lane[k].sym_start = stream_s7.lane[k].sym_start & stream_s7.valid;
      acq_unit_stream.lane[k].eps       = eps_s7[k];
      acq_unit_stream.lane[k].sts       = stream_s7.lane[k].sts & stream_s7.valid;
      acq_unit_stream.lane[k].sts_first = stream_s7.lane[k].sts_first & stream_s7.valid;
    end
  end

  // returns are taken only once a lag of this operation has left, because after a start without
  // an abort the cir engine can still return lags of the earlier operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_sent <= 1'b0;
    end else if (flush) begin
      lag_sent <= 1'b0;
    end else if (valid_s7) begin
      lag_sent <= 1'b1;
    end
  end

  // decision
  itc_acq_tl #(
      .SYM_UNITS_W(SYM_UNITS_W)
  ) u_tl (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (ctl_rx_cmd.start),
      .abort         (ctl_rx_cmd.abort),
      .acq_cfg       (ctl_rx_cfg.acq),
      .sym_units     (sym_units),
      .sym_taps      (sym_taps),
      .arm_valid     (arm_valid),
      .arm_time      (arm_time),
      .lag_sent      (lag_sent),
      .cir_acq_tl    (cir_acq_tl),
      .led_acq_phase (led_acq_phase),
      .acq_trk_detect(acq_trk_detect)
  );

endmodule
