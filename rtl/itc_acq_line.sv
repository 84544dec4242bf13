module itc_acq_line
  import itc_pkg::*;
#(
    parameter int unsigned SPAN_W = 10
) (
    input  logic                                           clk,
    input  logic                                           gclk,
    input  logic                                           rst_n,
    input  logic                                           take,
    input  logic                                           pipe_en,
    input  logic                                           start,
    input  logic                                           flush,
    input  logic        [           1:0]                   align,
    input  logic        [    SPAN_W-1:0]                   span_len,
    input  logic        [CODE_LEN_W-1:0]                   flag_slot,
    input  tb_t                                            tag_offset,
    input  trk_stream_t                                    trk_acq_stream,
    input  logic        [     LANES-1:0]                   sts_e0,
    input  logic        [     LANES-1:0]                   sts_first_e0,
    output logic        [     LANES-1:0]                   use_lag_e1,
    output logic        [     LANES-1:0]                   sym_start_e1,
    output logic        [     LANES-1:0]                   skip_s3,
    output corr_smp_t   [     LANES-1:0][CODE_LEN_MAX-1:0] tap_smp,
    output acq_stream_t                                    line_s3
);

  localparam int unsigned LINE_SAMPLES = CHIP_NS * (CODE_LEN_MAX - 1) + LANES;
  localparam int unsigned LINE_WORDS = LINE_SAMPLES / LANES;
  localparam logic [SPAN_W-1:0] RUN_MAX = '1;
  localparam int unsigned EARLY_WORDS = 2;
  localparam int unsigned FLAG_SLOT_MIN = CODE_LEN_MIN - 1;

  typedef struct packed {
    logic      valid;
    logic      hold;
    logic      framed;
    logic      seeded;
    trk_lane_t lane;
  } in_smp_t;

  typedef trk_lane_t [LANES-1:0] line_word_t;

  in_smp_t    [     LANES-1:0]                   cur_smp;
  in_smp_t    [     LANES-1:0]                   prev_smp;
  in_smp_t    [     LANES-1:0]                   prev_eff;
  in_smp_t    [     LANES-1:0]                   aligned;

  line_word_t [LINE_WORDS-1:0]                   line_q;
  trk_lane_t  [     LANES-1:0][CODE_LEN_MAX-1:0] early_rec;
  logic       [     LANES-1:0]                   use_lag_e0;
  logic       [     LANES-1:0]                   sym_start_e0;
  logic       [     LANES-1:0]                   skip_e1;
  logic       [     LANES-1:0]                   skip_e0;

  logic       [    SPAN_W-1:0]                   valid_run;
  logic       [    SPAN_W-1:0]                   hold_gap;
  logic       [    SPAN_W-1:0]                   framed_run;
  logic       [    SPAN_W-1:0]                   seeded_run;
  logic       [    SPAN_W-1:0]                   valid_run_next;
  logic       [    SPAN_W-1:0]                   hold_gap_next;
  logic       [    SPAN_W-1:0]                   framed_run_next;
  logic       [    SPAN_W-1:0]                   seeded_run_next;

  logic                                          valid_s0;
  logic                                          hold_s0;
  logic                                          framed_s0;
  logic                                          seeded_s0;
  tb_t                                           tag_s0;

  logic                                          valid_s1;
  logic                                          hold_s1;
  logic                                          framed_s1;
  logic                                          seeded_s1;
  tb_t                                           tag_s1;
  logic       [     LANES-1:0]                   use_lag_s1;
  logic       [     LANES-1:0]                   sym_start_s1;
  logic       [     LANES-1:0]                   skip_s1;
  logic       [     LANES-1:0]                   sts_s1;
  logic       [     LANES-1:0]                   sts_first_s1;

  logic                                          valid_s2;
  logic                                          hold_s2;
  logic                                          framed_s2;
  logic                                          seeded_s2;
  tb_t                                           tag_s2;
  logic       [     LANES-1:0]                   use_lag_s2;
  logic       [     LANES-1:0]                   sym_start_s2;
  logic       [     LANES-1:0]                   skip_s2;
  logic       [     LANES-1:0]                   sts_s2;
  logic       [     LANES-1:0]                   sts_first_s2;

  logic                                          valid_s3;
  logic                                          hold_s3;
  logic                                          framed_s3;
  logic                                          seeded_s3;
  tb_t                                           tag_s3;
  logic       [     LANES-1:0]                   use_lag_s3;
  logic       [     LANES-1:0]                   sym_start_s3;
  logic       [     LANES-1:0]                   sts_s3;
  logic       [     LANES-1:0]                   sts_first_s3;

  function automatic logic [SPAN_W-1:0] run_add(input logic [SPAN_W-1:0] run);
    logic [SPAN_W:0] sum;
    sum = {1'b0, run} + (SPAN_W + 1)'(LANES);
    return sum[SPAN_W] ? RUN_MAX : sum[SPAN_W-1:0];
  endfunction

  // input sample gating
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      cur_smp[l].valid  = trk_acq_stream.valid & take;
      cur_smp[l].hold   = trk_acq_stream.hold & take;
      cur_smp[l].framed = trk_acq_stream.framed & take;
      cur_smp[l].seeded = trk_acq_stream.seeded & take;
      cur_smp[l].lane   = trk_acq_stream.lane[l];
      prev_eff[l]       = prev_smp[l];
      if (start) begin
        prev_eff[l].valid  = 1'b0;
        prev_eff[l].hold   = 1'b0;
        prev_eff[l].framed = 1'b0;
        prev_eff[l].seeded = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_smp <= '0;
    end else if (pipe_en) begin
      prev_smp <= cur_smp;
    end
  end

  // delay by (L - 1) mod 3 samples so that the newest tap sits at a fixed place
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (l >= int'(align)) begin
        aligned[l] = cur_smp[l-int'(align)];
      end else begin
        aligned[l] = prev_eff[LANES+l-int'(align)];
      end
    end
  end

  // span flags
  always_comb begin
    logic [SPAN_W-1:0] valid_base;
    logic [SPAN_W-1:0] hold_base;
    logic [SPAN_W-1:0] framed_base;
    logic [SPAN_W-1:0] seeded_base;

    valid_base = start ? '0 : valid_run;
    hold_base = start ? RUN_MAX : hold_gap;
    framed_base = start ? '0 : framed_run;
    seeded_base = start ? '0 : seeded_run;

    valid_run_next = run_add(valid_base);
    hold_gap_next = run_add(hold_base);
    framed_run_next = run_add(framed_base);
    seeded_run_next = run_add(seeded_base);
    for (int l = 0; l < LANES; l++) begin
      if (!aligned[l].valid) valid_run_next = SPAN_W'(LANES - 1 - l);
      if (aligned[l].hold) hold_gap_next = SPAN_W'(LANES - 1 - l);
      if (!aligned[l].framed) framed_run_next = SPAN_W'(LANES - 1 - l);
      if (!aligned[l].seeded) seeded_run_next = SPAN_W'(LANES - 1 - l);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_run  <= '0;
      hold_gap   <= RUN_MAX;
      framed_run <= '0;
      seeded_run <= '0;
      valid_s0   <= 1'b0;
      hold_s0    <= 1'b0;
      framed_s0  <= 1'b0;
      seeded_s0  <= 1'b0;
    end else if (pipe_en) begin
      valid_run  <= valid_run_next;
      hold_gap   <= hold_gap_next;
      framed_run <= framed_run_next;
      seeded_run <= seeded_run_next;
      valid_s0   <= valid_run_next >= span_len;
      hold_s0    <= hold_gap_next < span_len;
      framed_s0  <= framed_run_next >= span_len;
      seeded_s0  <= seeded_run_next >= span_len;
    end
  end

  // sample delay line
  always_ff @(posedge gclk) begin
    line_q[0] <= {aligned[2].lane, aligned[1].lane, aligned[0].lane};
    for (int m = 1; m < LINE_WORDS; m++) begin
      line_q[m] <= line_q[m-1];
    end
    tag_s0 <= trk_acq_stream.tag - tag_offset;
  end

  // slot s of lag j sits 8s + 2 - j samples behind the newest sample
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      for (int s = 0; s < CODE_LEN_MAX; s++) begin
        tap_smp[j][s] = line_q[(CHIP_NS*s+LANES-1-j)/LANES][LANES-1-((CHIP_NS*s+LANES-1-j)%LANES)].smp;
      end
    end
  end

  // the flags of a window's first sample are read two words early, so that the sequence
  // select can be registered before the window reaches the trees
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      for (int s = 0; s < CODE_LEN_MAX; s++) begin
        int unsigned behind;
        behind = CHIP_NS * (s < FLAG_SLOT_MIN ? FLAG_SLOT_MIN : s) + LANES - 1 - j;
        early_rec[j][s] = line_q[behind/LANES-EARLY_WORDS][LANES-1-(behind%LANES)];
      end
    end
  end

  always_ff @(posedge gclk) begin
    for (int j = 0; j < LANES; j++) begin
      use_lag_e1[j]   <= early_rec[j][flag_slot].use_lag;
      sym_start_e1[j] <= early_rec[j][flag_slot].sym_start;
      skip_e1[j]      <= early_rec[j][flag_slot].skip;
    end
    use_lag_e0   <= use_lag_e1;
    sym_start_e0 <= sym_start_e1;
    skip_e0      <= skip_e1;
  end

  // window and span flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (pipe_en) begin
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge gclk) begin
    hold_s1      <= hold_s0;
    framed_s1    <= framed_s0;
    seeded_s1    <= seeded_s0;
    tag_s1       <= tag_s0;
    use_lag_s1   <= use_lag_e0;
    sym_start_s1 <= sym_start_e0;
    skip_s1      <= skip_e0;
    sts_s1       <= sts_e0;
    sts_first_s1 <= sts_first_e0;

    hold_s2      <= hold_s1;
    framed_s2    <= framed_s1;
    seeded_s2    <= seeded_s1;
    tag_s2       <= tag_s1;
    use_lag_s2   <= use_lag_s1;
    sym_start_s2 <= sym_start_s1;
    skip_s2      <= skip_s1;
    sts_s2       <= sts_s1;
    sts_first_s2 <= sts_first_s1;

    hold_s3      <= hold_s2;
    framed_s3    <= framed_s2;
    seeded_s3    <= seeded_s2;
    tag_s3       <= tag_s2;
    use_lag_s3   <= use_lag_s2;
    sym_start_s3 <= sym_start_s2;
    skip_s3      <= skip_s2;
    sts_s3       <= sts_s2;
    sts_first_s3 <= sts_first_s2;
  end

  // window stream flags
  always_comb begin
    line_s3.valid  = valid_s3;
    line_s3.hold   = hold_s3;
    line_s3.framed = framed_s3;
    line_s3.seeded = seeded_s3;
    line_s3.tag    = tag_s3;
    line_s3.sym    = '0;
    for (int j = 0; j < LANES; j++) begin
      line_s3.lane[j].use_lag   = use_lag_s3[j] & valid_s3;
      line_s3.lane[j].sym_start = sym_start_s3[j] & valid_s3;
      line_s3.lane[j].tap       = '0;
      line_s3.lane[j].y         = '0;
      line_s3.lane[j].eps       = '0;
      line_s3.lane[j].sts       = sts_s3[j] & valid_s3;
      line_s3.lane[j].sts_first = sts_first_s3[j] & valid_s3;
    end
  end

endmodule
