module itc_dem_vit
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        clear,
    input logic      [ PAY_STEP_W-1:0] symbols,
    input logic      [PAY_BYTES_W-1:0] bytes,
    input dem_soft_t                   soft_vit_pair,

    output logic       vit_byte_valid,
    output logic [7:0] vit_byte_index,
    output logic [7:0] vit_byte_data,
    output logic       vit_byte_last
);

  localparam int unsigned STATES = 64;
  localparam int unsigned STATE_W = 6;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned UNITS = STATES / ROUNDS;
  localparam int unsigned HALF = STATES / 2;
  localparam int unsigned PM_W = 12;
  localparam logic [PM_W-1:0] PM_START = PM_W'(-512);
  localparam int unsigned BM_W = SOFT_W + 1;
  localparam logic [6:0] GEN_133 = 7'o133;
  localparam logic [6:0] GEN_171 = 7'o171;
  localparam int unsigned DEPTH = 128;
  localparam int unsigned ADDR_W = 7;
  localparam int unsigned BLOCK = 16;
  localparam int unsigned TRACE_DEPTH = 96;
  localparam int unsigned REGULAR_LEAD = BLOCK + TRACE_DEPTH - 1;
  localparam int unsigned CRC_BYTES = 4;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_TRACE,
    ST_EMIT
  } state_e;

  logic signed [BM_W-1:0] branch_s1[4];
  logic acs_busy;
  logic [1:0] acs_round;
  logic acs_last;
  logic read_high;
  logic input_one;

  logic [STATES-1:0][PM_W-1:0] metric;
  logic [UNITS-1:0][PM_W-1:0] metric_round;
  logic [UNITS-1:0][PM_W-1:0] metric_first;
  logic [UNITS-1:0][PM_W-1:0] metric_second;
  logic [UNITS-1:0] decision_round;
  logic [UNITS-1:0] decision_first;
  logic [UNITS-1:0] decision_second;
  logic [UNITS-1:0] decision_third;
  logic [STATES-1:0] decision;
  logic [PAY_STEP_W-1:0] step;

  logic regular_due;
  logic final_due;
  logic [PAY_STEP_W-1:0] next_low;
  logic queue_valid;
  logic queue_final;
  logic [PAY_STEP_W-1:0] queue_start;
  logic [PAY_STEP_W-1:0] queue_low;
  logic take_queue;

  state_e state;
  logic trace_final;
  logic [PAY_STEP_W-1:0] trace_low;
  logic [PAY_STEP_W-1:0] read_step;
  logic reading;
  logic word_valid;
  logic [PAY_STEP_W-1:0] word_step;
  logic [STATES-1:0] word;
  logic [STATE_W-1:0] trace_state;
  logic [DEPTH-1:0] decoded;
  logic [7:0] emit_index;
  logic [7:0] emit_end;
  logic [7:0] last_byte;

  // branch metrics by {c133, c171}
  always_ff @(posedge clk) begin
    if (soft_vit_pair.valid) begin
      branch_s1[0] <= BM_W'(soft_vit_pair.s133) + BM_W'(soft_vit_pair.s171);
      branch_s1[1] <= BM_W'(soft_vit_pair.s133) - BM_W'(soft_vit_pair.s171);
      branch_s1[2] <= BM_W'(soft_vit_pair.s171) - BM_W'(soft_vit_pair.s133);
      branch_s1[3] <= -BM_W'(soft_vit_pair.s133) - BM_W'(soft_vit_pair.s171);
    end
  end

  // four rounds of 16 units per step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_busy  <= 1'b0;
      acs_round <= '0;
    end else if (clear) begin
      acs_busy  <= 1'b0;
      acs_round <= '0;
    end else if (soft_vit_pair.valid || acs_busy) begin
      acs_busy  <= soft_vit_pair.valid || !acs_last;
      acs_round <= acs_busy ? acs_round + 1'b1 : '0;
    end
  end

  assign acs_last  = acs_busy && acs_round == 2'(ROUNDS - 1);

  // rounds 0 to 3 take the target groups 0, 2, 1 and 3, so the lower half is read first
  assign read_high = acs_round[1];
  assign input_one = acs_round[0];

  // add-compare-select, unit k on target 16 * group + k
  for (genvar k = 0; k < UNITS; k++) begin : g_acs
    logic [1:0] out_even;
    logic [1:0] out_odd;
    logic [PM_W-1:0] pred_even;
    logic [PM_W-1:0] pred_odd;
    logic [PM_W-1:0] cand_even;
    logic [PM_W-1:0] cand_odd;
    logic [PM_W-1:0] difference;

    assign out_even = branch_bits({read_high, (STATE_W - 1)'(2 * k)}, input_one);
    assign out_odd = branch_bits({read_high, (STATE_W - 1)'(2 * k + 1)}, input_one);
    assign pred_even = read_high ? metric[HALF+2*k] : metric[2*k];
    assign pred_odd = read_high ? metric[HALF+2*k+1] : metric[2*k+1];
    assign cand_even = pred_even + PM_W'(branch_s1[out_even]);
    assign cand_odd = pred_odd + PM_W'(branch_s1[out_odd]);
    assign difference = cand_odd - cand_even;
    assign decision_round[k] = !difference[PM_W-1] && difference != '0;
    assign metric_round[k] = decision_round[k] ? cand_odd : cand_even;
  end

  // groups 0 and 2 wait until the lower half has been read
  always_ff @(posedge clk) begin
    if (acs_busy && acs_round == 2'd0) begin
      metric_first   <= metric_round;
      decision_first <= decision_round;
    end
  end

  always_ff @(posedge clk) begin
    if (acs_busy && acs_round == 2'd1) begin
      metric_second   <= metric_round;
      decision_second <= decision_round;
    end
  end

  always_ff @(posedge clk) begin
    if (acs_busy && acs_round == 2'd2) begin
      decision_third <= decision_round;
    end
  end

  assign decision = {decision_round, decision_second, decision_third, decision_first};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric <= '0;
      step   <= '0;
    end else if (clear) begin
      for (int s = 0; s < STATES; s++) begin
        metric[s] <= s == 0 ? '0 : PM_START;
      end
      step <= '0;
    end else if (acs_busy && acs_round == 2'd2) begin
      metric[UNITS-1:0]       <= metric_first;
      metric[2*UNITS-1:UNITS] <= metric_round;
    end else if (acs_last) begin
      metric[3*UNITS-1:2*UNITS] <= metric_second;
      metric[STATES-1:3*UNITS]  <= metric_round;
      step                      <= step + 1'b1;
    end
  end

  // survivor memory
  itc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(STATES)
  ) u_survivor (
      .clk  (clk),
      .re   (reading),
      .raddr(read_step[ADDR_W-1:0]),
      .rdata(word),
      .we   (acs_last),
      .waddr(step[ADDR_W-1:0]),
      .wdata(decision)
  );

  // traceback requests
  assign regular_due = acs_last && step[3:0] == 4'(BLOCK - 1)
      && step >= PAY_STEP_W'(REGULAR_LEAD) && step < symbols - 1'b1;
  assign final_due = acs_last && step == symbols - 1'b1;
  assign take_queue = state == ST_IDLE && queue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= 1'b0;
      queue_final <= 1'b0;
      queue_start <= '0;
      queue_low   <= '0;
      next_low    <= '0;
    end else if (clear) begin
      queue_valid <= 1'b0;
      queue_final <= 1'b0;
      queue_start <= '0;
      queue_low   <= '0;
      next_low    <= '0;
    end else if (regular_due || final_due) begin
      queue_valid <= 1'b1;
      queue_final <= final_due;
      queue_start <= step;
      queue_low   <= final_due ? next_low : step - PAY_STEP_W'(REGULAR_LEAD);
      if (regular_due) begin
        next_low <= next_low + PAY_STEP_W'(BLOCK);
      end
    end else if (take_queue) begin
      queue_valid <= 1'b0;
    end
  end

  // traceback and byte output
  assign last_byte = 8'(bytes) + 8'(CRC_BYTES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      trace_final <= 1'b0;
      trace_low   <= '0;
      read_step   <= '0;
      reading     <= 1'b0;
      word_valid  <= 1'b0;
      word_step   <= '0;
      trace_state <= '0;
      emit_index  <= '0;
      emit_end    <= '0;
    end else if (clear) begin
      state      <= ST_IDLE;
      reading    <= 1'b0;
      word_valid <= 1'b0;
    end else begin
      word_valid <= reading;
      word_step  <= read_step;
      unique case (state)
        ST_IDLE: begin
          if (take_queue) begin
            state       <= ST_TRACE;
            trace_final <= queue_final;
            trace_low   <= queue_low;
            read_step   <= queue_start;
            reading     <= 1'b1;
            trace_state <= '0;
          end
        end
        ST_TRACE: begin
          if (reading) begin
            if (read_step == trace_low) begin
              reading <= 1'b0;
            end else begin
              read_step <= read_step - 1'b1;
            end
          end
          if (word_valid) begin
            trace_state <= {trace_state[STATE_W-2:0], word[trace_state]};
            if (word_step == trace_low) begin
              state      <= ST_EMIT;
              emit_index <= 8'(trace_low >> 3);
              emit_end   <= trace_final ? last_byte : 8'(trace_low >> 3) + 1'b1;
            end
          end
        end
        ST_EMIT: begin
          emit_index <= emit_index + 1'b1;
          if (emit_index == emit_end) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // decoded bits by step, bit 5 of the state is the input bit of that step
  always_ff @(posedge clk) begin
    if (state == ST_TRACE && word_valid) begin
      decoded[word_step[ADDR_W-1:0]] <= trace_state[STATE_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_byte_valid <= 1'b0;
      vit_byte_index <= '0;
      vit_byte_data  <= '0;
      vit_byte_last  <= 1'b0;
    end else begin
      vit_byte_valid <= state == ST_EMIT && !clear;
      vit_byte_last  <= state == ST_EMIT && !clear && trace_final && emit_index == emit_end;
      if (state == ST_EMIT) begin
        vit_byte_index <= emit_index;
        vit_byte_data  <= decoded[{emit_index[3:0], 3'b000}+:8];
      end
    end
  end

  function automatic logic [1:0] branch_bits(input logic [STATE_W-1:0] from, input logic bit_in);
    logic [6:0] register;
    register = {bit_in, from};
    return {^(register & GEN_133), ^(register & GEN_171)};
  endfunction

endmodule
