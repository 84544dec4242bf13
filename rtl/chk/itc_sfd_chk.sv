// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the trackers reset on it
module itc_sfd_chk
  import itc_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input rx_cfg_t              ctl_rx_cfg,
    input cmd_t                 ctl_rx_cmd,
    input fpd_result_t          fpd_sfd_result,
    input sfd_decision_t        sfd_trk_decision,
    input logic                 sfd_ctl_match,
    input sfd_result_t          sfd_ctl_result,
    // verilator lint_on UNUSEDSIGNAL
    input logic                 running,
    input logic          [ 6:0] ref_count,
    input logic signed   [20:0] ref_i,
    input logic signed   [20:0] ref_q,
    input logic                 held_s2,
    input logic          [41:0] power,
    input logic signed   [28:0] scaled_ref_i,
    input logic signed   [28:0] scaled_ref_q,
    input logic                 ref_empty,
    input logic                 ref_restart,
    input logic                 restart_s2,
    input logic                 prompt_s2,
    input logic                 clear_s2,
    input logic                 held_in,
    input logic                 fill_full,
    input logic                 refuse_pulse,
    input logic                 negated_armed,
    input logic          [ 4:0] negated_threshold,
    input logic                 sum_event,
    input logic                 avg_missing,
    input logic                 avg_ready,
    input logic                 prompt_in,
    input logic                 record_write,
    input logic          [ 1:0] record_index,
    input logic                 marker_take,
    input logic          [ 1:0] marker_index,
    input logic                 ring_write,
    input logic          [ 2:0] ring_index,
    input logic                 count_event,
    input logic          [ 2:0] count_index,
    input logic                 sum_first,
    input logic                 div_start,
    input logic                 div_flush
);

  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned DECISION_STAGES = 3;
  localparam int unsigned RECORD_STAGES = 3;
  localparam int unsigned RESULT_STAGES = 7;
  localparam int unsigned WINDOW = 16;
  localparam logic [31:0] RUN_STOP = 32'((1 << 16) - 1);

  logic matched;
  logic reported;
  logic first_path;
  logic decided;
  logic restarted;
  sym_t last_decision;
  logic signed [8:0] count_twice;
  logic [41:0] power_expected;
  logic signed [28:0] scaled_i_expected;
  logic signed [28:0] scaled_q_expected;
  logic scaled_settled;
  logic refused;
  logic [7:0] refuse_age;
  logic [2:0] flush_age;
  logic restart_out;
  logic fresh_open;
  logic clear_out;
  logic clear_expect_s1;
  logic clear_expect_s2;

  // shadow of the search, counted at the decision output
  logic [31:0] number;
  logic [31:0] others;
  logic [31:0] head_others;
  tern_t [WINDOW-2:0] recent;
  tern_t [WINDOW-1:0] pattern;
  logic [31:0] length;
  logic eligible;
  logic [4:0] count;
  logic [4:0] negated_count;
  logic [4:0] window_others;
  logic [31:0] run;
  logic [31:0] run_others;
  logic ratio_kept;
  logic qualified;
  logic count_hit;
  logic negated_hit;

  function automatic tern_t negate(tern_t value);
    return {value[0] && !value[1], value[0]};
  endfunction

  // operation tags, a new epoch at every start and abort
  logic [EPOCH_W-1:0] epoch;
  logic [EPOCH_W-1:0] decision_tag[DECISION_STAGES];
  logic [EPOCH_W-1:0] reference_tag;
  logic [EPOCH_W-1:0] record_tag[4];
  logic [EPOCH_W-1:0] marker_tag;
  logic [EPOCH_W-1:0] symbol_tag[RECORD_STAGES];
  logic [EPOCH_W-1:0] ring_tag[8];
  logic [EPOCH_W-1:0] event_tag;
  logic [EPOCH_W-1:0] entry_tag;
  logic sums_started;
  logic [EPOCH_W-1:0] sums_tag;
  logic [EPOCH_W-1:0] div_tag;
  logic [EPOCH_W-1:0] result_tag[RESULT_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused    <= 1'b0;
      matched    <= 1'b0;
      reported   <= 1'b0;
      first_path <= 1'b0;
      decided    <= 1'b0;
      restarted  <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      refused    <= 1'b0;
      matched    <= 1'b0;
      reported   <= 1'b0;
      first_path <= 1'b0;
      decided    <= 1'b0;
      restarted  <= 1'b0;
    end else begin
      if (refuse_pulse) begin
        refused <= 1'b1;
      end
      if (restart_s2) begin
        restarted <= 1'b1;
      end
      if (sfd_ctl_match) begin
        matched <= 1'b1;
      end
      if (sfd_ctl_result.valid) begin
        reported <= 1'b1;
      end
      if (fpd_sfd_result.valid) begin
        first_path <= 1'b1;
      end
      if (sfd_trk_decision.valid) begin
        decided <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sfd_trk_decision.valid) begin
      last_decision <= sfd_trk_decision.sym;
    end
  end

  // result age of a refusal, and the cycles after start or abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_age <= '0;
      flush_age  <= '0;
    end else begin
      refuse_age <= ctl_rx_cmd.start || ctl_rx_cmd.abort ? '0 : {refuse_age[6:0], refuse_pulse};
      flush_age  <= {flush_age[1:0], ctl_rx_cmd.start || ctl_rx_cmd.abort};
    end
  end

  // every held cycle of the stream clears
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_expect_s1 <= 1'b0;
      clear_expect_s2 <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      clear_expect_s1 <= 1'b0;
      clear_expect_s2 <= 1'b0;
    end else begin
      clear_expect_s1 <= held_in;
      clear_expect_s2 <= clear_expect_s1;
    end
  end

  // decision numbers from the seeded restart or a later held clear, and the decisions of the run
  // and of its head other than +1, counted without saturation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_out <= 1'b0;
      clear_out   <= 1'b0;
      fresh_open  <= 1'b0;
      number      <= '0;
      others      <= '0;
      head_others <= '0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      restart_out <= 1'b0;
      clear_out   <= 1'b0;
      fresh_open  <= 1'b0;
      number      <= '0;
      others      <= '0;
      head_others <= '0;
    end else begin
      restart_out <= prompt_s2 && ref_restart;
      clear_out   <= clear_expect_s2;
      if (restart_out) begin
        fresh_open <= 1'b1;
      end
      if (clear_out || restart_out) begin
        number      <= 32'(!clear_out);
        others      <= '0;
        head_others <= '0;
      end else if (fresh_open && sfd_trk_decision.valid) begin
        number <= number + 1'b1;
        if (number != '0 && sfd_trk_decision.decision != TERN_PLUS) begin
          others <= others + 1'b1;
        end
        if (number > 32'(SFD_HEAD_SKIP) && number <= 32'(SFD_HEAD_LEN)
            && sfd_trk_decision.decision != TERN_PLUS) begin
          head_others <= head_others + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sfd_trk_decision.valid) begin
      recent <= {recent[WINDOW-3:0], sfd_trk_decision.decision};
    end
  end

  // window of the decision on the output, pattern symbol M - 1 last
  always_comb begin
    length = 32'(ctl_rx_cfg.sfd.len);
    for (int m = 0; m < WINDOW; m++) begin
      if (ctl_rx_cfg.sfd.pos[m] && !ctl_rx_cfg.sfd.neg[m]) begin
        pattern[m] = TERN_PLUS;
      end else if (ctl_rx_cfg.sfd.neg[m] && !ctl_rx_cfg.sfd.pos[m]) begin
        pattern[m] = TERN_MINUS;
      end else begin
        pattern[m] = TERN_ZERO;
      end
    end
    count         = '0;
    negated_count = '0;
    window_others = '0;
    for (int m = 0; m < WINDOW; m++) begin
      if (32'(m) + 1 < length) begin
        if (recent[length-2-32'(m)] == pattern[m]) begin
          count = count + 1'b1;
        end
        if (recent[length-2-32'(m)] == negate(pattern[m])) begin
          negated_count = negated_count + 1'b1;
        end
        if (recent[length-2-32'(m)] != TERN_PLUS) begin
          window_others = window_others + 1'b1;
        end
      end else if (32'(m) + 1 == length) begin
        if (sfd_trk_decision.decision == pattern[m]) begin
          count = count + 1'b1;
        end
        if (sfd_trk_decision.decision == negate(pattern[m])) begin
          negated_count = negated_count + 1'b1;
        end
      end
    end
    eligible = sfd_trk_decision.valid && fresh_open && !restart_out && number + 1 >= length;
    run = number - length;
    run_others = others - 32'(window_others);
    ratio_kept = run_others * 16 <= run && run < RUN_STOP;
    qualified = number >= length + SFD_RUN_MIN && head_others <= SFD_HEAD_OTHERS && ratio_kept;
    count_hit = count >= ctl_rx_cfg.sfd.match_min;
    negated_hit = negated_count >= negated_threshold;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      epoch <= epoch + 1'b1;
    end
  end

  // pipeline tag shadows
  always_ff @(posedge clk) begin
    decision_tag[0] <= epoch;
    for (int s = 1; s < DECISION_STAGES; s++) begin
      decision_tag[s] <= decision_tag[s-1];
    end
    symbol_tag[0] <= epoch;
    for (int s = 1; s < RECORD_STAGES; s++) begin
      symbol_tag[s] <= symbol_tag[s-1];
    end
    result_tag[0] <= epoch;
    for (int s = 1; s < RESULT_STAGES; s++) begin
      result_tag[s] <= result_tag[s-1];
    end
    event_tag <= epoch;
    if (ctl_rx_cmd.start && !ctl_rx_cmd.abort) begin
      reference_tag <= epoch + 1'b1;
    end else if (running && !matched && (prompt_s2 || clear_s2)) begin
      reference_tag <= decision_tag[DECISION_STAGES-2];
    end
    if (record_write) begin
      record_tag[record_index] <= epoch;
    end
    if (marker_take) begin
      marker_tag <= record_tag[marker_index];
    end
    if (ring_write) begin
      ring_tag[ring_index] <= symbol_tag[RECORD_STAGES-1];
    end
    if (count_event) begin
      entry_tag <= ring_tag[count_index];
    end
    if (sum_event && sum_first) begin
      sums_tag <= entry_tag;
    end
    if (div_start && !div_flush) begin
      div_tag <= epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_started <= 1'b0;
    end else if (ctl_rx_cmd.start || ctl_rx_cmd.abort) begin
      sums_started <= 1'b0;
    end else if (sum_event && sum_first) begin
      sums_started <= 1'b1;
    end
  end

  // shared reference products against the reference itself
  assign count_twice       = {1'b0, ref_count, 1'b0};
  assign power_expected    = 42'(ref_i) * 42'(ref_i) + 42'(ref_q) * 42'(ref_q);
  assign scaled_i_expected = 29'(ref_i) * 29'(count_twice);
  assign scaled_q_expected = 29'(ref_q) * 29'(count_twice);

  // the scaled reference is read one cycle ahead of the power
  always_ff @(posedge clk) begin
    scaled_settled <= scaled_ref_i == scaled_i_expected && scaled_ref_q == scaled_q_expected;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_decision_running :
  assert property (sfd_trk_decision.valid |-> running);
  a_decision_order :
  assert property (sfd_trk_decision.valid && decided |-> sfd_trk_decision.sym != last_decision);
  a_decision_code :
  assert property (sfd_trk_decision.valid |-> sfd_trk_decision.decision != 2'b10);
  a_match_once :
  assert property (sfd_ctl_match |-> !matched && running);
  a_result_once :
  assert property (sfd_ctl_result.valid |-> !reported && running);
  a_result_after_match :
  assert property (sfd_ctl_result.valid |-> matched || refused);
  a_stop_once :
  assert property (sfd_ctl_match || refuse_pulse
                   |-> !matched && !refused && !(sfd_ctl_match && refuse_pulse) && running);
  a_stop_window :
  assert property (sfd_ctl_match || refuse_pulse |-> eligible);
  a_stop_first :
  assert property (eligible && !matched && !refused && (count_hit || negated_hit)
                   |-> sfd_ctl_match || refuse_pulse);
  a_match_qualified :
  assert property (sfd_ctl_match |-> count_hit && qualified);
  a_held_clear :
  assert property (running |-> clear_s2 == clear_expect_s2);
  a_refuse_reason :
  assert property (refuse_pulse |-> count_hit ? !qualified : negated_hit);
  a_negated_armed :
  assert property (prompt_s2 && running && !ref_restart && fill_full |-> negated_armed);
  a_refuse_result :
  assert property (refuse_age[7] |-> sfd_ctl_result.valid && sfd_ctl_result.cir_short
                   && sfd_ctl_result.marker_sym == '0 && sfd_ctl_result.timestamp == '0);
  a_refuse_result_time :
  assert property (sfd_ctl_result.valid && refused |-> refuse_age[7]);
  a_flush :
  assert property (flush_age != '0
                   |-> !sfd_trk_decision.valid && !sfd_ctl_match && !sfd_ctl_result.valid);
  a_result_after_first_path :
  assert property (sfd_ctl_result.valid && !sfd_ctl_result.cir_short |-> first_path);
  a_reference_count :
  assert property (ref_count <= 7'd64);
  a_reference_empty :
  assert property (ref_empty == (ref_count == 7'd0));
  a_restart_once :
  assert property (restart_s2 |-> !restarted && prompt_s2 && running);
  a_restart_count :
  assert property (ref_restart |=> ref_count <= 7'd1);
  a_restart_decision :
  assert property (ref_restart && !ctl_rx_cmd.abort
                   |=> sfd_trk_decision.valid && sfd_trk_decision.decision != TERN_MINUS);
  a_reference_settled :
  assert property (prompt_s2 && !held_s2 && !ref_empty && !ref_restart
                   |-> power == power_expected && scaled_settled);
  a_sum_found :
  assert property (sum_event |-> !avg_missing);
  a_averages_first :
  assert property (sfd_ctl_result.valid && !sfd_ctl_result.cir_short |-> avg_ready);

  // no output of an earlier operation
  a_start_clears_reference :
  assert property (ctl_rx_cmd.start && !ctl_rx_cmd.abort
                   |=> ref_count == '0 && ref_i == '0 && ref_q == '0);
  a_prompt_current :
  assert property (prompt_in |-> running);
  a_decision_current :
  assert property (sfd_trk_decision.valid || sfd_ctl_match
                   |-> decision_tag[DECISION_STAGES-1] == epoch);
  a_reference_current :
  assert property (running && (prompt_s2 || clear_s2) |-> decision_tag[DECISION_STAGES-2] == epoch);
  a_reference_built_now :
  assert property (prompt_s2 && running && !ref_empty && !ref_restart |-> reference_tag == epoch);
  a_symbol_current :
  assert property (ring_write |-> symbol_tag[RECORD_STAGES-1] == epoch);
  a_sum_current :
  assert property (sum_event |-> event_tag == epoch && entry_tag == epoch);
  a_division_current :
  assert property (div_start && !div_flush |-> sums_started && sums_tag == epoch);
  a_averages_current :
  assert property (avg_ready |-> div_tag == epoch);
  a_marker_current :
  assert property (sfd_ctl_result.valid && !refused |-> marker_tag == epoch);
  a_result_current :
  assert property (sfd_ctl_result.valid |-> result_tag[RESULT_STAGES-1] == epoch);

endmodule

bind itc_sfd itc_sfd_chk u_sfd_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_rx_cfg       (ctl_rx_cfg),
    .ctl_rx_cmd       (ctl_rx_cmd),
    .fpd_sfd_result   (fpd_sfd_result),
    .sfd_trk_decision (sfd_trk_decision),
    .sfd_ctl_match    (sfd_ctl_match),
    .sfd_ctl_result   (sfd_ctl_result),
    .running          (running),
    .ref_count        (ref_count),
    .ref_i            (ref_i),
    .ref_q            (ref_q),
    .held_s2          (held_s2),
    .power            (power),
    .scaled_ref_i     (scaled_ref_i),
    .scaled_ref_q     (scaled_ref_q),
    .ref_empty        (ref_empty),
    .ref_restart      (ref_restart),
    .restart_s2       (restart_s2),
    .prompt_s2        (prompt_s2),
    .clear_s2         (clear_s2),
    .held_in          (stream_take && acq_sfd_stream.hold),
    .fill_full        (fill_full),
    .refuse_pulse     (refuse_pulse),
    .negated_armed    (negated_armed),
    .negated_threshold(negated_threshold),
    .sum_event        (u_avg.event_s1),
    .avg_missing      (avg_missing),
    .avg_ready        (avg_ready),
    .prompt_in        (prompt_s1),
    .record_write     (running && !rx_flush && trk_sfd_sym.valid),
    .record_index     (trk_sfd_sym.sym[1:0]),
    .marker_take      (matched && !marker_seen),
    .marker_index     (marker_sym[1:0]),
    .ring_write       (u_avg.valid_s3),
    .ring_index       (u_avg.sym_s3[2:0]),
    .count_event      (u_avg.count_event),
    .count_index      (cir_sfd_status.last_sym[2:0]),
    .sum_first        (u_avg.event_first_s1),
    .div_start        (u_avg.div_start),
    .div_flush        (rx_flush)
);
