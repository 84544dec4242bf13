module itc_ctl_pattern
  import itc_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  sfd_cfg_t reg_pat_sfd_cfg,
    output logic     pat_chk_ok
);

  localparam int unsigned COUNT_W = $clog2(SFD_LEN_MAX + 1);
  localparam int unsigned MATCH_W = $bits(reg_pat_sfd_cfg.match_min);

  tern_t [SFD_LEN_MAX-1:0]                  pattern;
  logic  [SFD_LEN_MAX-1:0]                  pattern_used;
  logic  [SFD_LEN_MAX-1:0]                  pattern_zero;
  logic  [SFD_LEN_MAX-1:0][SFD_LEN_MAX-1:0] window_agree;
  logic  [    COUNT_W-1:0]                  zero_count;
  logic  [SFD_LEN_MAX-1:0][    COUNT_W-1:0] window_count;

  logic                                     zero_below;
  logic  [SFD_LEN_MAX-1:0]                  window_below;

  logic                                     zero_below_s1;
  logic  [SFD_LEN_MAX-1:0]                  window_below_s1;

  // pattern symbols
  always_comb begin
    for (int m = 0; m < SFD_LEN_MAX; m++) begin
      if (reg_pat_sfd_cfg.pos[m] && !reg_pat_sfd_cfg.neg[m]) begin
        pattern[m] = TERN_PLUS;
      end else if (reg_pat_sfd_cfg.neg[m] && !reg_pat_sfd_cfg.pos[m]) begin
        pattern[m] = TERN_MINUS;
      end else begin
        pattern[m] = TERN_ZERO;
      end
      pattern_used[m] = SFD_LEN_W'(m) < reg_pat_sfd_cfg.len;
      pattern_zero[m] = pattern_used[m] && pattern[m] == TERN_ZERO;
    end
  end

  // preamble running into the pattern, window W_j at shift d = M - j
  // Shifts above M are left unmasked. Their windows hold only preamble and count
  // the same as W_0.
  always_comb begin
    for (int d = 1; d <= SFD_LEN_MAX; d++) begin
      for (int m = 0; m < SFD_LEN_MAX; m++) begin
        if (m < d) begin
          window_agree[d-1][m] = pattern_used[m] && pattern[m] == TERN_PLUS;
        end else begin
          window_agree[d-1][m] = pattern_used[m] && pattern[m] == pattern[m-d];
        end
      end
    end
  end

  // agreement counts
  always_comb begin
    zero_count   = '0;
    window_count = '0;
    for (int m = 0; m < SFD_LEN_MAX; m++) begin
      zero_count = zero_count + COUNT_W'(pattern_zero[m]);
    end
    for (int w = 0; w < SFD_LEN_MAX; w++) begin
      for (int m = 0; m < SFD_LEN_MAX; m++) begin
        window_count[w] = window_count[w] + COUNT_W'(window_agree[w][m]);
      end
    end
  end

  // thresholds
  always_comb begin
    zero_below = MATCH_W'(zero_count) < reg_pat_sfd_cfg.match_min;
    for (int w = 0; w < SFD_LEN_MAX; w++) begin
      window_below[w] = MATCH_W'(window_count[w]) < reg_pat_sfd_cfg.match_min;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_below_s1   <= 1'b0;
      window_below_s1 <= '0;
    end else begin
      zero_below_s1   <= zero_below;
      window_below_s1 <= window_below;
    end
  end

  assign pat_chk_ok = zero_below_s1 && &window_below_s1;

endmodule
