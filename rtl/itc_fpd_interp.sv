module itc_fpd_interp
  import itc_pkg::*;
  import itc_fpd_fir_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                      start,
    input cir_val_t [FIR_WINDOW-1:0] taps,

    output logic                          done,
    output logic signed [FIR_CARRY_W-1:0] carry,
    output logic signed [     FRAC_W-1:0] frac
);

  localparam int unsigned POSITIONS = 26;
  localparam int unsigned INDEX_W = $clog2(POSITIONS + 1);
  localparam int unsigned PROD_W = CIR_W + FIR_COEF_W;
  localparam int unsigned ACC_W = PROD_W + 3;
  localparam int unsigned UP_W = CIR_W + 2;
  localparam int unsigned UP_MAG_W = UP_W + 1;
  localparam int unsigned DIFF_W = UP_MAG_W + 2;
  localparam int unsigned POS_W = 9;
  localparam int unsigned STEPS = 4;
  localparam int unsigned SHIFT_W = $clog2(CIR_W);

  typedef struct packed {
    logic signed [UP_W-1:0] i;
    logic signed [UP_W-1:0] q;
  } up_val_t;

  typedef enum logic [2:0] {
    INTERP_IDLE,
    INTERP_RUN,
    INTERP_SETUP,
    INTERP_DIVIDE,
    INTERP_FINISH
  } interp_state_e;

  interp_state_e                  state;
  logic          [   INDEX_W-1:0] issue_index;
  logic                           issue_q;
  logic                           issue;

  // tap scaling
  logic          [     CIR_W-1:0] tap_spread;
  logic          [   SHIFT_W-1:0] tap_bits;
  logic          [   SHIFT_W-1:0] tap_shift;

  // s1: operand select
  logic                           valid_s1;
  logic                           last_s1;
  logic                           q_s1;
  logic signed   [     CIR_W-1:0] window_s1   [FIR_TAPS];
  logic signed   [FIR_COEF_W-1:0] coef_s1     [FIR_TAPS];

  // s2: products
  logic                           valid_s2;
  logic                           last_s2;
  logic                           q_s2;
  logic signed   [    PROD_W-1:0] prod_s2     [FIR_TAPS];

  // s3 to s5: adder tree and rounding
  logic                           valid_s3;
  logic                           last_s3;
  logic                           q_s3;
  logic signed   [     ACC_W-1:0] sum4_s3     [       4];
  logic                           valid_s4;
  logic                           last_s4;
  logic                           q_s4;
  logic signed   [     ACC_W-1:0] sum2_s4     [       2];
  logic                           valid_s5;
  logic                           last_s5;
  up_val_t                        value_s5;

  // s6 to s8: magnitude
  logic                           valid_s6;
  logic                           last_s6;
  logic          [      UP_W-1:0] abs_i_s6;
  logic          [      UP_W-1:0] abs_q_s6;
  logic                           valid_s7;
  logic                           last_s7;
  logic          [      UP_W-1:0] high_s7;
  logic          [      UP_W-1:0] low_s7;
  logic                           valid_s8;
  logic                           last_s8;
  logic          [  UP_MAG_W-1:0] mag_s8;

  // lobe search
  logic          [   INDEX_W-1:0] mag_index;
  logic          [  UP_MAG_W-1:0] mag_prev2;
  logic          [  UP_MAG_W-1:0] mag_prev1;
  logic                           found;
  logic          [   INDEX_W-1:0] peak_index;
  logic          [  UP_MAG_W-1:0] mag_minus;
  logic          [  UP_MAG_W-1:0] mag_centre;
  logic          [  UP_MAG_W-1:0] mag_plus;
  logic                           search_done;

  // parabola and division
  logic signed   [    DIFF_W-1:0] slope;
  logic signed   [    DIFF_W-1:0] curve;
  logic          [    DIFF_W-1:0] remainder;
  logic          [    DIFF_W-1:0] divisor;
  logic          [     STEPS-1:0] quotient;
  logic          [           2:0] step;
  logic                           negative;
  logic                           usable;
  logic          [           3:0] rounded;
  logic signed   [     POS_W-1:0] delta;
  logic signed   [     POS_W-1:0] position;
  logic signed   [     POS_W-1:0] carry_wide;

  assign issue = state == INTERP_RUN && issue_index < INDEX_W'(POSITIONS);

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= INTERP_IDLE;
      issue_index <= '0;
      issue_q     <= 1'b0;
      step        <= '0;
      done        <= 1'b0;
    end else if (flush) begin
      state <= INTERP_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        INTERP_IDLE: begin
          if (start) begin
            state       <= INTERP_RUN;
            issue_index <= '0;
            issue_q     <= 1'b0;
          end
        end
        INTERP_RUN: begin
          if (issue) begin
            issue_q <= !issue_q;
            if (issue_q) begin
              issue_index <= issue_index + 1'b1;
            end
          end
          if (search_done) begin
            state <= INTERP_SETUP;
          end
        end
        INTERP_SETUP: begin
          state <= INTERP_DIVIDE;
          step  <= '0;
        end
        INTERP_DIVIDE: begin
          step <= step + 1'b1;
          if (step == 3'(STEPS - 1)) begin
            state <= INTERP_FINISH;
          end
        end
        INTERP_FINISH: begin
          state <= INTERP_IDLE;
          done  <= 1'b1;
        end
        default: begin
          state <= INTERP_IDLE;
        end
      endcase
    end
  end

  // valid chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      valid_s1 <= issue && !flush;
      valid_s2 <= valid_s1 && !flush;
      valid_s3 <= valid_s2 && !flush;
      valid_s4 <= valid_s3 && !flush;
      valid_s5 <= valid_s4 && q_s4 && !flush;
      valid_s6 <= valid_s5 && !flush;
      valid_s7 <= valid_s6 && !flush;
      valid_s8 <= valid_s7 && !flush;
    end
  end

  // tap scaling
  // The window is shifted up until its widest component fills CIR_W bits, because a CIR of a few
  // accumulated chips otherwise loses the vertex to the rounding of v and of the magnitude.
  always_comb begin
    tap_spread = '0;
    for (int k = 0; k < FIR_WINDOW; k++) begin
      tap_spread |= taps[k].i ^ {CIR_W{taps[k].i[CIR_W-1]}};
      tap_spread |= taps[k].q ^ {CIR_W{taps[k].q[CIR_W-1]}};
    end
    tap_bits = '0;
    for (int b = 0; b < CIR_W - 1; b++) begin
      if (tap_spread[b]) begin
        tap_bits = SHIFT_W'(b + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == INTERP_IDLE && start) begin
      tap_shift <= SHIFT_W'(CIR_W - 1) - tap_bits;
    end
  end

  // s1: eight scaled input taps and the phase coefficients of position j = issue_index - 5
  always_ff @(posedge clk) begin
    if (issue) begin
      logic [INDEX_W-1:0] shifted;
      shifted = issue_index + INDEX_W'(3);
      last_s1 <= issue_index == INDEX_W'(POSITIONS - 1);
      q_s1    <= issue_q;
      for (int k = 0; k < FIR_TAPS; k++) begin
        coef_s1[k] <= $signed(FIR_COEF[shifted[2:0]][k]);
        window_s1[k] <= (issue_q ? taps[32'(shifted[INDEX_W-1:3])+k].q
            : taps[32'(shifted[INDEX_W-1:3])+k].i) <<< tap_shift;
      end
    end
  end

  // s2: products
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      last_s2 <= last_s1;
      q_s2    <= q_s1;
      for (int k = 0; k < FIR_TAPS; k++) begin
        prod_s2[k] <= PROD_W'(window_s1[k]) * PROD_W'(coef_s1[k]);
      end
    end
  end

  // s3 to s5: adder tree and rounding, Q completes the position
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      last_s3 <= last_s2;
      q_s3    <= q_s2;
      for (int k = 0; k < 4; k++) begin
        sum4_s3[k] <= ACC_W'(prod_s2[2*k]) + ACC_W'(prod_s2[2*k+1]);
      end
    end
    if (valid_s3) begin
      last_s4 <= last_s3;
      q_s4    <= q_s3;
      for (int k = 0; k < 2; k++) begin
        sum2_s4[k] <= sum4_s3[2*k] + sum4_s3[2*k+1];
      end
    end
    if (valid_s4) begin
      logic signed [ACC_W-1:0] total;
      total = sum2_s4[0] + sum2_s4[1] + ACC_W'(1 << (FIR_SHIFT - 1));
      last_s5 <= last_s4;
      if (q_s4) begin
        value_s5.q <= UP_W'(total >>> FIR_SHIFT);
      end else begin
        value_s5.i <= UP_W'(total >>> FIR_SHIFT);
      end
    end
  end

  // s6 to s8: magnitude, max plus a quarter of min
  always_ff @(posedge clk) begin
    if (valid_s5) begin
      last_s6  <= last_s5;
      abs_i_s6 <= value_s5.i[UP_W-1] ? UP_W'(-value_s5.i) : UP_W'(value_s5.i);
      abs_q_s6 <= value_s5.q[UP_W-1] ? UP_W'(-value_s5.q) : UP_W'(value_s5.q);
    end
    if (valid_s6) begin
      last_s7 <= last_s6;
      high_s7 <= (abs_i_s6 >= abs_q_s6) ? abs_i_s6 : abs_q_s6;
      low_s7  <= (abs_i_s6 >= abs_q_s6) ? abs_q_s6 : abs_i_s6;
    end
    if (valid_s7) begin
      last_s8 <= last_s7;
      mag_s8  <= UP_MAG_W'(high_s7) + UP_MAG_W'(low_s7 >> 2);
    end
  end

  // lobe search for the first j in [-4, 19] with M(j) >= M(j + 1), else j = 19
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_index   <= '0;
      found       <= 1'b0;
      search_done <= 1'b0;
    end else if (flush || start) begin
      mag_index   <= '0;
      found       <= 1'b0;
      search_done <= 1'b0;
    end else begin
      search_done <= valid_s8 && last_s8;
      if (valid_s8) begin
        mag_index <= mag_index + 1'b1;
        if (mag_index >= INDEX_W'(2) && !found && mag_prev1 >= mag_s8) begin
          found <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      mag_prev2 <= mag_prev1;
      mag_prev1 <= mag_s8;
      if (mag_index >= INDEX_W'(2) && !found && (mag_prev1 >= mag_s8 || last_s8)) begin
        peak_index <= mag_index - 1'b1;
        mag_minus  <= mag_prev2;
        mag_centre <= mag_prev1;
        mag_plus   <= mag_s8;
      end
    end
  end

  // parabola vertex, delta = round(4 * A / B) by a four-step restoring division
  assign slope = $signed({2'b00, mag_plus}) - $signed({2'b00, mag_minus});
  assign curve = $signed(
      {1'b0, mag_centre, 1'b0}
  ) - $signed(
      {2'b00, mag_minus}
  ) - $signed(
      {2'b00, mag_plus}
  );

  always_ff @(posedge clk) begin
    if (state == INTERP_SETUP) begin
      negative  <= slope < 0;
      usable    <= mag_minus <= mag_centre && curve > 0;
      remainder <= slope < 0 ? DIFF_W'(-slope) : DIFF_W'(slope);
      divisor   <= DIFF_W'(curve);
      quotient  <= '0;
    end
    if (state == INTERP_DIVIDE) begin
      if (remainder >= divisor) begin
        remainder <= (remainder - divisor) << 1;
        quotient  <= {quotient[STEPS-2:0], 1'b1};
      end else begin
        remainder <= remainder << 1;
        quotient  <= {quotient[STEPS-2:0], 1'b0};
      end
    end
  end

  // the fallback peak j = 19 can sit on a rising slope, where the quotient saturates at 15
  assign rounded = usable ? 4'((5'(quotient) + 5'd1) >> 1) : 4'd0;
  assign delta = negative ? -POS_W'(rounded) : POS_W'(rounded);
  assign position = POS_W'($signed({1'b0, peak_index}) - 5) * 8 + delta;
  assign carry_wide = (position + POS_W'(32)) >>> 6;

  always_ff @(posedge clk) begin
    if (state == INTERP_FINISH) begin
      carry <= FIR_CARRY_W'(carry_wide);
      frac  <= FRAC_W'(position - (carry_wide <<< 6));
    end
  end

endmodule
