module itc_ctl_code_check
  import itc_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    // only the code, the peak fraction and the searchback window are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t reg_code_rx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    code_chk_ok,
    output logic    code_chk_current
);

  localparam int unsigned LAGS = (CODE_LEN_MAX + 1) / 2;
  localparam int unsigned STEP_LAGS = 8;
  localparam int unsigned STEPS = LAGS / STEP_LAGS;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned LAG_W = $clog2(LAGS + 1);
  localparam int unsigned CHIP_GROUP = 16;
  localparam int unsigned CHIP_GROUPS = (CODE_LEN_MAX + CHIP_GROUP - 1) / CHIP_GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(CHIP_GROUP + 1);
  localparam int unsigned CHIP_COUNT_W = $clog2(CODE_LEN_MAX + 1);
  localparam int unsigned SUM_W = CHIP_COUNT_W + 1;
  localparam int unsigned LEVEL_W = CHIP_COUNT_W + 9;
  localparam int unsigned WINDOW_W = TAP_W + 1;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned SIDELOBE_MARGIN = 8;
  localparam int unsigned LAG_TAPS = 8;

  typedef struct packed {
    logic [CODE_LEN_MAX-1:0] pos;
    logic [CODE_LEN_MAX-1:0] neg;
  } chips_t;

  typedef struct packed {
    code_cfg_t             code;
    tap_t                  window;
    logic [FRACTION_W-1:0] fraction;
  } pass_cfg_t;

  typedef struct packed {
    logic                                   valid;
    logic                                   last;
    logic [STEP_LAGS-1:0]                   used;
    logic [STEP_LAGS-1:0]                   in_code;
    logic [STEP_LAGS-1:0][CHIP_COUNT_W-1:0] agree;
    logic [STEP_LAGS-1:0][CHIP_COUNT_W-1:0] differ;
  } step_t;

  pass_cfg_t                      stage_cfg;
  logic                           pass_start;
  logic                           step_run;
  logic        [CODE_LEN_MAX-1:0] last_chip;
  chips_t                         lag_chips       [STEP_LAGS+1];
  step_t                          step_eval;

  logic                           armed_q;
  pass_cfg_t                      pass_q;
  chips_t                         rotate_q;
  logic        [      STEP_W-1:0] step_q;
  step_t                          step_s1;
  logic        [CHIP_COUNT_W-1:0] chips_q;

  logic signed [    FRACTION_W:0] fraction_margin;
  logic signed [       LEVEL_W:0] peak_level;
  logic        [   STEP_LAGS-1:0] lag_reaches;
  logic        [   STEP_LAGS-1:0] lag_repeats;
  logic                           refused_q;
  logic                           done_q;

  function automatic logic [CHIP_COUNT_W-1:0] chip_count(input logic [CODE_LEN_MAX-1:0] chips);
    logic        [ CHIP_GROUPS-1:0][GROUP_COUNT_W-1:0] group;
    logic        [CHIP_COUNT_W-1:0]                    count;
    int unsigned                                       chip;
    group = '0;
    for (int g = 0; g < CHIP_GROUPS; g++) begin
      for (int k = 0; k < CHIP_GROUP; k++) begin
        chip = g * CHIP_GROUP + k;
        if (chip < CODE_LEN_MAX) begin
          group[g] = group[g] + GROUP_COUNT_W'(chips[chip]);
        end
      end
    end
    count = '0;
    for (int g = 0; g < CHIP_GROUPS; g++) begin
      count = count + CHIP_COUNT_W'(group[g]);
    end
    return count;
  endfunction

  // one chip of rotation modulo L, chips from L on stay zero
  function automatic chips_t rotate_one(input chips_t chips, input logic [CODE_LEN_MAX-1:0] last);
    chips_t result;
    result.pos = (chips.pos >> 1) | (last & {CODE_LEN_MAX{chips.pos[0]}});
    result.neg = (chips.neg >> 1) | (last & {CODE_LEN_MAX{chips.neg[0]}});
    return result;
  endfunction

  // pass restart on any change of the fields it reads
  assign stage_cfg.code     = reg_code_rx_cfg.code;
  assign stage_cfg.window   = reg_code_rx_cfg.fpd.sb_window;
  assign stage_cfg.fraction = reg_code_rx_cfg.fpd.peak_frac;

  assign pass_start         = !armed_q || stage_cfg != pass_q;
  assign step_run           = step_q != STEP_W'(STEPS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      pass_q  <= '0;
    end else if (pass_start) begin
      armed_q <= 1'b1;
      pass_q  <= stage_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
      step_q   <= '0;
    end else if (pass_start) begin
      rotate_q.pos <= stage_cfg.code.pos;
      rotate_q.neg <= stage_cfg.code.neg;
      step_q       <= '0;
    end else if (step_run) begin
      rotate_q <= lag_chips[STEP_LAGS];
      step_q   <= step_q + 1'b1;
    end
  end

  // eight lags a step
  assign last_chip = CODE_LEN_MAX'(1) << (pass_q.code.len - 1'b1);

  assign lag_chips[0] = rotate_q;

  for (genvar j = 1; j <= STEP_LAGS; j++) begin : g_rotate
    assign lag_chips[j] = rotate_one(lag_chips[j-1], last_chip);
  end

  always_comb begin
    logic [LAG_W-1:0] lag;
    step_eval.valid = step_run && !pass_start;
    step_eval.last  = step_q == STEP_W'(STEPS - 1);
    for (int j = 0; j < STEP_LAGS; j++) begin
      lag = LAG_W'(STEP_LAGS) * LAG_W'(step_q) + LAG_W'(j + 1);
      step_eval.in_code[j] = {1'b0, pass_q.code.len} + 8'd1 >= 8'(2) * 8'(lag);
      step_eval.used[j] = WINDOW_W'(pass_q.window) + WINDOW_W'(LAG_TAPS - 1)
                          >= WINDOW_W'(LAG_TAPS) * WINDOW_W'(lag)
                       && step_eval.in_code[j];
      step_eval.agree[j] = chip_count((pass_q.code.pos & lag_chips[j+1].pos) |
                                      (pass_q.code.neg & lag_chips[j+1].neg));
      step_eval.differ[j] = chip_count((pass_q.code.pos & lag_chips[j+1].neg) |
                                       (pass_q.code.neg & lag_chips[j+1].pos));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1 <= '0;
      chips_q <= '0;
    end else begin
      step_s1 <= step_eval;
      chips_q <= chip_count(pass_q.code.pos | pass_q.code.neg);
    end
  end

  // the 8·R(0) margin is taken off b to keep one product
  assign fraction_margin = signed'({1'b0, pass_q.fraction})
                         - signed'((FRACTION_W + 1)'(SIDELOBE_MARGIN));
  assign peak_level = (LEVEL_W + 1)'(fraction_margin) * signed'((LEVEL_W + 1)'(chips_q));

  // a sidelobe counts when 256·|R(k)| + 8·R(0) exceeds b·R(0)
  // |R(k)| = R(0) at any lag makes the code a shift of itself, whose copy ties with the path
  always_comb begin
    logic signed [SUM_W-1:0] sum;
    logic [CHIP_COUNT_W-1:0] size;
    for (int j = 0; j < STEP_LAGS; j++) begin
      sum = signed'(SUM_W'(step_s1.agree[j])) - signed'(SUM_W'(step_s1.differ[j]));
      size = sum < 0 ? CHIP_COUNT_W'(-sum) : CHIP_COUNT_W'(sum);
      lag_reaches[j] = step_s1.used[j] && signed'((LEVEL_W + 1)'({size, 8'd0})) > peak_level;
      lag_repeats[j] = step_s1.in_code[j] && size == chips_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
      done_q    <= 1'b0;
    end else if (pass_start) begin
      refused_q <= 1'b0;
      done_q    <= 1'b0;
    end else if (step_s1.valid) begin
      refused_q <= refused_q || |lag_reaches || |lag_repeats;
      done_q    <= step_s1.last;
    end
  end

  assign code_chk_ok      = !refused_q;
  assign code_chk_current = done_q && !pass_start;

endmodule
