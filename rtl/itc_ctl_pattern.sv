module itc_ctl_pattern
  import itc_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  sfd_cfg_t reg_pat_sfd_cfg,
    output logic     pat_chk_ok
);

  localparam int unsigned COUNT_W = $clog2(SFD_LEN_MAX + 2);

  tern_t [SFD_LEN_MAX-1:0]                  pattern;
  logic  [SFD_LEN_MAX-1:0]                  pattern_used;
  logic  [SFD_LEN_MAX-1:0][SFD_LEN_MAX-1:0] ahead_agree;
  logic  [SFD_LEN_MAX-1:0][SFD_LEN_MAX-1:0] ahead_step;
  logic  [SFD_LEN_MAX-1:0][SFD_LEN_MAX-1:0] after_agree;
  logic  [SFD_LEN_MAX-1:0][SFD_LEN_MAX-1:0] after_step;
  logic  [SFD_LEN_MAX-1:0][    COUNT_W-1:0] ahead_count;
  logic  [SFD_LEN_MAX-1:0][    COUNT_W-1:0] after_count;
  logic  [SFD_LEN_MAX-1:0]                  ahead_below;
  logic  [SFD_LEN_MAX-1:0]                  after_below;

  logic  [SFD_LEN_MAX-1:0]                  ahead_below_s1;
  logic  [SFD_LEN_MAX-1:0]                  after_below_s1;

  function automatic logic is_zero(input tern_t value);
    return value == TERN_ZERO;
  endfunction

  // pattern symbols, followed by silence from M on
  always_comb begin
    for (int m = 0; m < SFD_LEN_MAX; m++) begin
      pattern_used[m] = SFD_LEN_W'(m) < reg_pat_sfd_cfg.len;
      if (!pattern_used[m]) begin
        pattern[m] = TERN_ZERO;
      end else if (reg_pat_sfd_cfg.pos[m] && !reg_pat_sfd_cfg.neg[m]) begin
        pattern[m] = TERN_PLUS;
      end else if (reg_pat_sfd_cfg.neg[m] && !reg_pat_sfd_cfg.pos[m]) begin
        pattern[m] = TERN_MINUS;
      end else begin
        pattern[m] = TERN_ZERO;
      end
    end
  end

  // preamble running into the pattern (W_j at shift M - j) and the pattern running into
  // silence (V_j at shift j)
  // Shifts above M are not masked, because their windows repeat W_0 and V_M. A window into silence
  // is one step off only where it still holds a pattern symbol, since an error there also makes the
  // true window miss.
  always_comb begin
    tern_t ahead;
    tern_t after;
    logic  after_used;
    for (int shift = 1; shift <= SFD_LEN_MAX; shift++) begin
      for (int m = 0; m < SFD_LEN_MAX; m++) begin
        ahead = (m < shift) ? TERN_PLUS : pattern[m-shift];
        after = (m + shift < SFD_LEN_MAX) ? pattern[m+shift] : TERN_ZERO;
        after_used = (m + shift < SFD_LEN_MAX) ? pattern_used[m+shift] : 1'b0;
        ahead_agree[shift-1][m] = pattern_used[m] && ahead == pattern[m];
        ahead_step[shift-1][m] = pattern_used[m] && is_zero(ahead) != is_zero(pattern[m]);
        after_agree[shift-1][m] = pattern_used[m] && after == pattern[m];
        after_step[shift-1][m] = after_used && is_zero(after) != is_zero(pattern[m]);
      end
    end
  end

  // agreement counts, plus one for a position one step off
  always_comb begin
    for (int w = 0; w < SFD_LEN_MAX; w++) begin
      ahead_count[w] = COUNT_W'(|ahead_step[w]);
      after_count[w] = COUNT_W'(|after_step[w]);
      for (int m = 0; m < SFD_LEN_MAX; m++) begin
        ahead_count[w] = ahead_count[w] + COUNT_W'(ahead_agree[w][m]);
        after_count[w] = after_count[w] + COUNT_W'(after_agree[w][m]);
      end
      ahead_below[w] = ahead_count[w] < COUNT_W'(reg_pat_sfd_cfg.match_min);
      after_below[w] = after_count[w] < COUNT_W'(reg_pat_sfd_cfg.match_min);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_below_s1 <= '0;
      after_below_s1 <= '0;
    end else begin
      ahead_below_s1 <= ahead_below;
      after_below_s1 <= after_below;
    end
  end

  assign pat_chk_ok = &ahead_below_s1 && &after_below_s1;

endmodule
