module itc_ctl_code_check
  import itc_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    // only the code, the peak fraction and the searchback window are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_cfg_t reg_code_rx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    code_chk_ok
);

  localparam int unsigned LAGS = (CODE_LEN_MAX + 1) / 2;
  localparam int unsigned CHIP_GROUP = 16;
  localparam int unsigned CHIP_GROUPS = (CODE_LEN_MAX + CHIP_GROUP - 1) / CHIP_GROUP;
  localparam int unsigned GROUP_SUM_W = $clog2(CHIP_GROUP + 1) + 1;
  localparam int unsigned GROUP_COUNT_W = $clog2(CHIP_GROUP + 1);
  localparam int unsigned CHIP_COUNT_W = $clog2(CODE_LEN_MAX + 1);
  localparam int unsigned SUM_W = CHIP_COUNT_W + 1;
  localparam int unsigned LEVEL_W = CHIP_COUNT_W + 9;
  localparam int unsigned WRAP_W = 2 * CODE_LEN_MAX;
  localparam int unsigned WINDOW_W = TAP_W + 1;
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned SIDELOBE_MARGIN = 8;

  logic        [CODE_LEN_MAX-1:0]                                     code_pos;
  logic        [CODE_LEN_MAX-1:0]                                     code_neg;
  logic        [      WRAP_W-1:0]                                     wrap_pos;
  logic        [      WRAP_W-1:0]                                     wrap_neg;
  logic        [        LAGS-1:0][  CHIP_GROUPS-1:0][GROUP_SUM_W-1:0] lag_group_sum;
  logic        [ CHIP_GROUPS-1:0][GROUP_COUNT_W-1:0]                  group_chips;
  logic        [        LAGS-1:0]                                     lag_used;
  logic signed [    FRACTION_W:0]                                     fraction_margin;

  logic        [        LAGS-1:0][  CHIP_GROUPS-1:0][GROUP_SUM_W-1:0] lag_group_sum_s1;
  logic        [ CHIP_GROUPS-1:0][GROUP_COUNT_W-1:0]                  group_chips_s1;
  logic        [        LAGS-1:0]                                     lag_used_s1;
  logic signed [    FRACTION_W:0]                                     fraction_margin_s1;

  logic        [CHIP_COUNT_W-1:0]                                     code_chips;
  logic signed [       LEVEL_W:0]                                     peak_level;
  logic        [        LAGS-1:0]                                     lag_reaches;

  assign code_pos = reg_code_rx_cfg.code.pos;
  assign code_neg = reg_code_rx_cfg.code.neg;

  // chips beyond L arrive masked, so the code repeated from L on wraps the lags
  assign wrap_pos = {{CODE_LEN_MAX{1'b0}}, code_pos}
                  | ({{CODE_LEN_MAX{1'b0}}, code_pos} << reg_code_rx_cfg.code.len);
  assign wrap_neg = {{CODE_LEN_MAX{1'b0}}, code_neg}
                  | ({{CODE_LEN_MAX{1'b0}}, code_neg} << reg_code_rx_cfg.code.len);

  // chip products by lag and group
  for (genvar lag = 1; lag <= LAGS; lag++) begin : g_lag
    logic [CHIP_GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;

    always_comb begin
      int unsigned chip;
      logic        agree;
      logic        differ;
      group_sum = '0;
      for (int g = 0; g < CHIP_GROUPS; g++) begin
        for (int k = 0; k < CHIP_GROUP; k++) begin
          chip = g * CHIP_GROUP + k;
          if (chip < CODE_LEN_MAX) begin
            agree  = (code_pos[chip] && wrap_pos[chip+lag]) || (code_neg[chip] && wrap_neg[chip+lag]);
            differ = (code_pos[chip] && wrap_neg[chip+lag]) || (code_neg[chip] && wrap_pos[chip+lag]);
            group_sum[g] = group_sum[g] + GROUP_SUM_W'(agree) - GROUP_SUM_W'(differ);
          end
        end
      end
    end

    assign lag_group_sum[lag-1] = group_sum;
  end

  // nonzero chips
  always_comb begin
    int unsigned chip;
    group_chips = '0;
    for (int g = 0; g < CHIP_GROUPS; g++) begin
      for (int k = 0; k < CHIP_GROUP; k++) begin
        chip = g * CHIP_GROUP + k;
        if (chip < CODE_LEN_MAX) begin
          group_chips[g] = group_chips[g] + GROUP_COUNT_W'(code_pos[chip] || code_neg[chip]);
        end
      end
    end
  end

  // lag k reaches into a window W = min(FPD_CFG1, 4L - 1) once W >= 8k - 7
  always_comb begin
    for (int lag = 1; lag <= LAGS; lag++) begin
      lag_used[lag-1] = WINDOW_W'(reg_code_rx_cfg.fpd.sb_window) + WINDOW_W'(7) >= WINDOW_W'(8 * lag)
                     && {1'b0, reg_code_rx_cfg.code.len} + 8'd1 >= 8'(2 * lag);
    end
  end

  // the 8·R(0) margin is taken off b here to keep one product in the second stage
  assign fraction_margin = signed'({1'b0, reg_code_rx_cfg.fpd.peak_frac})
                         - signed'((FRACTION_W + 1)'(SIDELOBE_MARGIN));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_group_sum_s1   <= '0;
      group_chips_s1     <= '0;
      lag_used_s1        <= '0;
      fraction_margin_s1 <= '0;
    end else begin
      lag_group_sum_s1   <= lag_group_sum;
      group_chips_s1     <= group_chips;
      lag_used_s1        <= lag_used;
      fraction_margin_s1 <= fraction_margin;
    end
  end

  // peak level (b - 8)·R(0)
  always_comb begin
    code_chips = '0;
    for (int g = 0; g < CHIP_GROUPS; g++) begin
      code_chips = code_chips + CHIP_COUNT_W'(group_chips_s1[g]);
    end
  end

  assign peak_level = (LEVEL_W + 1)'(fraction_margin_s1) * signed'((LEVEL_W + 1)'(code_chips));

  // a sidelobe counts when 256·|R(k)| + 8·R(0) exceeds b·R(0)
  always_comb begin
    logic signed [SUM_W-1:0] sum;
    logic [CHIP_COUNT_W-1:0] size;
    for (int lag = 0; lag < LAGS; lag++) begin
      sum = '0;
      for (int g = 0; g < CHIP_GROUPS; g++) begin
        sum = sum + SUM_W'(signed'(lag_group_sum_s1[lag][g]));
      end
      size = sum < 0 ? CHIP_COUNT_W'(-sum) : CHIP_COUNT_W'(sum);
      lag_reaches[lag] = lag_used_s1[lag] && signed'((LEVEL_W + 1)'({size, 8'd0})) > peak_level;
    end
  end

  assign code_chk_ok = !(|lag_reaches);

endmodule
