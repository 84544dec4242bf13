module itc_sfd_avg
  import itc_pkg::*;
#(
    parameter int unsigned X_W = TB_W + 8
) (
    input logic clk,
    input logic rst_n,
    input logic rx_start,
    input logic rx_abort,
    input logic running,

    /* verilator lint_off UNUSEDSIGNAL */
    input trk_sym_t    trk_sfd_sym,
    input cir_status_t cir_sfd_status,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                    avg_ready,
    output tb_t                     avg_base_time,
    output logic signed [  X_W-1:0] avg_mean_x,
    output sym_t                    avg_first_sym,
    output sym_t                    avg_last_sym,
    output tb_t                     avg_centre_time,
    output logic        [NCO_W-1:0] avg_centre_phase,
    output logic        [NCO_W-1:0] avg_centre_freq,
    output logic                    avg_missing
);

  localparam int unsigned RING = 8;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned PHASE_W = 64;
  localparam int unsigned SUM_X_W = X_W + ACC_SYM_W;
  localparam int unsigned SUM_F_W = NCO_W + ACC_SYM_W;
  localparam int unsigned SAMPLES_W = 12;
  localparam int unsigned EXPECT_W = NCO_W + SAMPLES_W;

  typedef struct packed {
    logic                    valid;
    sym_t                    sym;
    logic signed [X_W-1:0]   x;
    logic [PHASE_W-1:0]      u;
    logic signed [NCO_W-1:0] f;
  } avg_entry_t;

  // record pipeline
  logic                        base_seen;
  tb_t                         base_time;
  logic        [    NCO_W-1:0] base_phase;
  tb_t                         prev_time;
  logic        [    NCO_W-1:0] prev_phase;
  logic signed [    NCO_W-1:0] prev_freq;
  logic        [  PHASE_W-1:0] prev_u;
  logic                        first_s1;
  logic                        valid_s1;
  logic                        valid_s2;
  logic                        valid_s3;
  sym_t                        sym_s1;
  sym_t                        sym_s2;
  sym_t                        sym_s3;
  logic signed [     TB_W-1:0] elapsed_s1;
  mu_t                         mu_s1;
  logic        [SAMPLES_W-1:0] samples_s1;
  logic        [    NCO_W-1:0] turn_s1;
  logic signed [    NCO_W-1:0] freq_s1;
  logic signed [    NCO_W-1:0] freq_prev_s1;
  logic signed [      X_W-1:0] x_s2;
  logic        [    NCO_W-1:0] turn_s2;
  logic signed [    NCO_W-1:0] freq_s2;
  logic signed [ EXPECT_W-1:0] expect_s2;
  logic                        first_s2;
  logic signed [      X_W-1:0] x_s3;
  logic signed [    NCO_W-1:0] freq_s3;
  logic signed [  PHASE_W-1:0] step_s3;
  logic                        first_s3;
  avg_entry_t  [     RING-1:0] ring;

  // accumulation sums
  logic        [ACC_SYM_W-1:0] prev_count;
  logic                        count_event;
  logic                        event_s1;
  logic                        event_first_s1;
  logic signed [      X_W-1:0] entry_x_s1;
  logic        [  PHASE_W-1:0] entry_u_s1;
  logic signed [    NCO_W-1:0] entry_f_s1;
  logic                        summing;
  logic        [  PHASE_W-1:0] first_u;
  sym_t                        first_sym;
  logic signed [  SUM_X_W-1:0] sum_x;
  logic        [  PHASE_W-1:0] sum_u;
  logic signed [  SUM_F_W-1:0] sum_f;
  logic                        div_start;
  logic        [ACC_SYM_W-1:0] div_count;
  logic                        done_x;
  logic                        done_u;
  logic                        done_f;
  logic signed [  SUM_X_W-1:0] mean_x;
  // the phase and frequency means are reported modulo one turn
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  PHASE_W-1:0] mean_u;
  logic signed [  SUM_F_W-1:0] mean_f;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        have_x;
  logic                        have_u;
  logic                        have_f;
  logic                        centre_valid;
  logic                        input_take;
  logic                        record_take;

  // records and accumulation status are dropped in the cycle of start or abort
  assign input_take  = running && !rx_start && !rx_abort;
  assign record_take = input_take && trk_sfd_sym.valid;

  // symbol values from each record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_seen <= 1'b0;
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
    end else if (rx_start || rx_abort) begin
      base_seen <= 1'b0;
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
    end else begin
      valid_s1 <= record_take;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      if (record_take) begin
        base_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_take) begin
      tb_t since_base;
      tb_t since_prev;
      since_base = trk_sfd_sym.start_time - (base_seen ? base_time : trk_sfd_sym.start_time);
      since_prev = trk_sfd_sym.start_time - prev_time;
      first_s1     <= !base_seen;
      sym_s1       <= trk_sfd_sym.sym;
      elapsed_s1   <= $signed(since_base);
      mu_s1        <= trk_sfd_sym.mu;
      samples_s1   <= SAMPLES_W'(since_prev >> UNIT_SHIFT);
      turn_s1      <= trk_sfd_sym.nco_phase - prev_phase;
      freq_s1      <= $signed(trk_sfd_sym.nco_freq);
      freq_prev_s1 <= prev_freq;
      prev_time    <= trk_sfd_sym.start_time;
      prev_phase   <= trk_sfd_sym.nco_phase;
      prev_freq    <= $signed(trk_sfd_sym.nco_freq);
      if (!base_seen) begin
        base_time  <= trk_sfd_sym.start_time;
        base_phase <= trk_sfd_sym.nco_phase;
      end
    end
    if (valid_s1) begin
      first_s2  <= first_s1;
      sym_s2    <= sym_s1;
      x_s2      <= (X_W'(elapsed_s1) <<< 8) + X_W'(mu_s1);
      turn_s2   <= turn_s1;
      freq_s2   <= freq_s1;
      expect_s2 <= EXPECT_W'(freq_prev_s1) * $signed({1'b0, samples_s1});
    end
    if (valid_s2) begin
      logic [NCO_W-1:0] correction;
      correction = turn_s2 - NCO_W'(expect_s2);
      first_s3 <= first_s2;
      sym_s3   <= sym_s2;
      x_s3     <= x_s2;
      freq_s3  <= freq_s2;
      step_s3  <= PHASE_W'(expect_s2) + PHASE_W'($signed(correction));
    end
    if (valid_s3) begin
      logic [PHASE_W-1:0] unwrapped;
      unwrapped = first_s3 ? '0 : prev_u + PHASE_W'(step_s3);
      prev_u <= unwrapped;
      ring[sym_s3[RING_W-1:0]] <= '{
          valid: 1'b1,
          sym: sym_s3,
          x: x_s3,
          u: unwrapped,
          f: freq_s3
      };
    end
    if (rx_start) begin
      for (int e = 0; e < RING; e++) begin
        ring[e].valid <= 1'b0;
      end
    end
  end

  // accumulation bounds from acc_count
  assign count_event = input_take && cir_sfd_status.acc_count != prev_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_count  <= '0;
      event_s1    <= 1'b0;
      summing     <= 1'b0;
      avg_missing <= 1'b0;
    end else if (rx_start || rx_abort) begin
      prev_count  <= cir_sfd_status.acc_count;
      event_s1    <= 1'b0;
      summing     <= 1'b0;
      avg_missing <= 1'b0;
    end else begin
      prev_count <= cir_sfd_status.acc_count;
      event_s1 <= count_event && cir_sfd_status.acc_count != '0;
      avg_missing <= count_event && cir_sfd_status.acc_count != '0
          && (!ring[cir_sfd_status.last_sym[RING_W-1:0]].valid
          || ring[cir_sfd_status.last_sym[RING_W-1:0]].sym != cir_sfd_status.last_sym);
      if (count_event) begin
        summing <= cir_sfd_status.acc_count != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (count_event) begin
      event_first_s1 <= cir_sfd_status.acc_count == ACC_SYM_W'(1);
      entry_x_s1     <= ring[cir_sfd_status.last_sym[RING_W-1:0]].x;
      entry_u_s1     <= ring[cir_sfd_status.last_sym[RING_W-1:0]].u;
      entry_f_s1     <= ring[cir_sfd_status.last_sym[RING_W-1:0]].f;
    end
    if (count_event && cir_sfd_status.acc_count == ACC_SYM_W'(1)) begin
      first_sym <= cir_sfd_status.last_sym;
    end
    if (event_s1 && event_first_s1) begin
      first_u <= entry_u_s1;
      sum_x   <= SUM_X_W'(entry_x_s1);
      sum_u   <= '0;
      sum_f   <= SUM_F_W'(entry_f_s1);
    end else if (event_s1) begin
      sum_x <= sum_x + SUM_X_W'(entry_x_s1);
      sum_u <= sum_u + (entry_u_s1 - first_u);
      sum_f <= sum_f + SUM_F_W'(entry_f_s1);
    end
    if (input_take && cir_sfd_status.acc_done) begin
      div_count    <= cir_sfd_status.acc_count;
      avg_last_sym <= cir_sfd_status.last_sym;
    end
  end

  // means, rounded half up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_start <= 1'b0;
    end else begin
      div_start <= input_take && cir_sfd_status.acc_done && summing;
    end
  end

  itc_sfd_div #(
      .NUM_W  (SUM_X_W),
      .COUNT_W(ACC_SYM_W)
  ) u_div_x (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(rx_start || rx_abort),
      .start(div_start),
      .sum  (sum_x),
      .count(div_count),
      .done (done_x),
      .mean (mean_x)
  );

  itc_sfd_div #(
      .NUM_W  (PHASE_W),
      .COUNT_W(ACC_SYM_W)
  ) u_div_u (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(rx_start || rx_abort),
      .start(div_start),
      .sum  ($signed(sum_u)),
      .count(div_count),
      .done (done_u),
      .mean (mean_u)
  );

  itc_sfd_div #(
      .NUM_W  (SUM_F_W),
      .COUNT_W(ACC_SYM_W)
  ) u_div_f (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(rx_start || rx_abort),
      .start(div_start),
      .sum  (sum_f),
      .count(div_count),
      .done (done_f),
      .mean (mean_f)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_x       <= 1'b0;
      have_u       <= 1'b0;
      have_f       <= 1'b0;
      centre_valid <= 1'b0;
    end else if (rx_start || rx_abort || div_start) begin
      have_x       <= 1'b0;
      have_u       <= 1'b0;
      have_f       <= 1'b0;
      centre_valid <= 1'b0;
    end else begin
      have_x       <= have_x || done_x;
      have_u       <= have_u || done_u;
      have_f       <= have_f || done_f;
      centre_valid <= have_x && have_u && have_f;
    end
  end

  // centre of the accumulation
  always_ff @(posedge clk) begin
    if (have_x && have_u && have_f && !centre_valid) begin
      avg_centre_time  <= base_time + TB_W'((mean_x + SUM_X_W'(1 << 7)) >>> 8);
      avg_centre_phase <= base_phase + first_u[NCO_W-1:0] + NCO_W'(mean_u);
      avg_centre_freq  <= NCO_W'(mean_f);
    end
  end

  assign avg_ready     = centre_valid;
  assign avg_base_time = base_time;
  assign avg_mean_x    = X_W'(mean_x);
  assign avg_first_sym = first_sym;

endmodule
