// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the rule figures reset on it
module itc_ctl_code_check_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input rx_cfg_t reg_code_rx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    code_chk_ok,
    input logic    code_chk_current
);

  localparam int unsigned SIDELOBE_SCALE = 256;
  localparam int unsigned SIDELOBE_MARGIN = 8;
  localparam int unsigned FRACTION_MAX = 255;
  localparam int unsigned CHIP_COUNT_W = $clog2(CODE_LEN_MAX + 1);
  localparam int unsigned PASS_CYCLES = 10;
  localparam int unsigned QUIET_W = $clog2(PASS_CYCLES + 1);

  code_cfg_t                    code;
  tap_t                         window;
  int                           fraction;
  logic      [CODE_LEN_MAX-1:0] code_outside;

  code_cfg_t                    code_q;
  tap_t                         window_q;
  logic      [CHIP_COUNT_W-1:0] peak_q;
  logic      [CHIP_COUNT_W-1:0] sidelobe_q;
  logic                         lag_examined_q;
  logic                         repeats_q;
  int                           fraction_q;
  logic                         changed;
  logic      [     QUIET_W-1:0] quiet;
  logic      [     QUIET_W-1:0] quiet_q;

  int                           peak_level;
  int                           sidelobe_level;
  logic                         refused;

  // R(0), the nonzero chips among chips 0 to L - 1
  function automatic int peak_chips(input code_cfg_t code_cfg);
    int peak;
    peak = 0;
    for (int chip = 0; chip < CODE_LEN_MAX; chip++) begin
      if (chip < int'(code_cfg.len) && (code_cfg.pos[chip] || code_cfg.neg[chip])) begin
        peak++;
      end
    end
    return peak;
  endfunction

  // largest periodic |R(k)| over lags 1 to ceil(W/8), W clamped to 4L - 1
  function automatic int largest_sidelobe(input code_cfg_t code_cfg, input tap_t window_cfg);
    int value[CODE_LEN_MAX];
    int length;
    int clamped;
    int sum;
    int largest;
    for (int chip = 0; chip < CODE_LEN_MAX; chip++) begin
      value[chip] = int'(code_cfg.pos[chip]) - int'(code_cfg.neg[chip]);
    end
    length  = int'(code_cfg.len);
    clamped = int'(window_cfg) < 4 * length - 1 ? int'(window_cfg) : 4 * length - 1;
    largest = 0;
    for (int lag = 1; lag <= (clamped + 7) / 8; lag++) begin
      sum = 0;
      for (int chip = 0; chip < length; chip++) begin
        sum += value[chip] * value[(chip+lag)%length];
      end
      if (sum < 0) begin
        sum = -sum;
      end
      if (sum > largest) begin
        largest = sum;
      end
    end
    return largest;
  endfunction

  // some |R(k)| = R(0) over lags 1 to ceil(L/2), the lags that the pass forms
  function automatic logic shift_repeats(input code_cfg_t code_cfg);
    int value[CODE_LEN_MAX];
    int length;
    int sum;
    int peak;
    logic repeats;
    for (int chip = 0; chip < CODE_LEN_MAX; chip++) begin
      value[chip] = int'(code_cfg.pos[chip]) - int'(code_cfg.neg[chip]);
    end
    length  = int'(code_cfg.len);
    peak    = peak_chips(code_cfg);
    repeats = 1'b0;
    for (int lag = 1; lag <= (length + 1) / 2; lag++) begin
      sum = 0;
      for (int chip = 0; chip < length; chip++) begin
        sum += value[chip] * value[(chip+lag)%length];
      end
      if (sum == peak || sum == -peak) begin
        repeats = 1'b1;
      end
    end
    return repeats;
  endfunction

  assign code         = reg_code_rx_cfg.code;
  assign window       = reg_code_rx_cfg.fpd.sb_window;
  assign fraction     = int'(reg_code_rx_cfg.fpd.peak_frac);
  assign code_outside = (code.pos | code.neg) >> code.len;

  // code and window figures, recomputed only when they change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_q         <= '0;
      window_q       <= '0;
      peak_q         <= '0;
      sidelobe_q     <= '0;
      lag_examined_q <= 1'b0;
      repeats_q      <= 1'b0;
    end else if (code != code_q || window != window_q) begin
      code_q         <= code;
      window_q       <= window;
      peak_q         <= CHIP_COUNT_W'(peak_chips(code));
      sidelobe_q     <= CHIP_COUNT_W'(largest_sidelobe(code, window));
      lag_examined_q <= window != '0 && code.len != '0;
      repeats_q      <= shift_repeats(code);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fraction_q <= 0;
    end else begin
      fraction_q <= fraction;
    end
  end

  // cycles since the last change, the first cycle out of reset counting as one
  assign changed = code != code_q || window != window_q || fraction != fraction_q;
  assign quiet   = changed ? '0 : quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (quiet != QUIET_W'(PASS_CYCLES)) begin
      quiet_q <= quiet + 1'b1;
    end else begin
      quiet_q <= quiet;
    end
  end

  // rule figures one sample back, which equal the present ones whenever the result is current
  assign peak_level = fraction_q * int'(peak_q);
  assign sidelobe_level = int'(SIDELOBE_SCALE) * int'(sidelobe_q) + int'(SIDELOBE_MARGIN) * int'(peak_q);
  assign refused = lag_examined_q && sidelobe_level > peak_level || repeats_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // staging code as decoded
  a_chip_one_sign :
  assert property ((code.pos & code.neg) == '0);

  a_chips_inside_code :
  assert property (code_outside == '0);

  // cleared stages accept
  a_accept_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> code_chk_ok);

  // sidelobe and shift rules, from the end of a pass that started with the present fields
  a_rule :
  assert property (code_chk_current |-> code_chk_ok == !refused);

  a_pass_length :
  assert property (code_chk_current == (quiet == QUIET_W'(PASS_CYCLES)));

  c_restart_in_pass :
  cover property (changed && quiet_q != '0 && quiet_q != QUIET_W'(PASS_CYCLES));

  c_refused_current :
  cover property (code_chk_current && !code_chk_ok);

  c_refused_at_limit :
  cover property (code_chk_current && refused && fraction_q < int'(FRACTION_MAX) && sidelobe_level <= peak_level + int'(peak_q));

  c_accepted_at_limit :
  cover property (code_chk_current && !refused && lag_examined_q && sidelobe_q != '0 && sidelobe_level > peak_level - int'(peak_q));

endmodule

bind itc_ctl_code_check itc_ctl_code_check_chk u_ctl_code_check_chk (.*);
