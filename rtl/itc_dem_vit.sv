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
  logic acs_valid;

  logic [STATES-1:0][PM_W-1:0] metric;
  logic [STATES-1:0][PM_W-1:0] metric_next;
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

  // branch metrics by the expected bits {c133, c171}
  always_ff @(posedge clk) begin
    if (soft_vit_pair.valid) begin
      branch_s1[0] <= BM_W'(soft_vit_pair.s133) + BM_W'(soft_vit_pair.s171);
      branch_s1[1] <= BM_W'(soft_vit_pair.s133) - BM_W'(soft_vit_pair.s171);
      branch_s1[2] <= BM_W'(soft_vit_pair.s171) - BM_W'(soft_vit_pair.s133);
      branch_s1[3] <= -BM_W'(soft_vit_pair.s133) - BM_W'(soft_vit_pair.s171);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acs_valid <= 1'b0;
    end else begin
      acs_valid <= soft_vit_pair.valid && !clear;
    end
  end

  // add-compare-select for every state
  for (genvar t = 0; t < STATES; t++) begin : g_acs
    localparam int unsigned PRED_EVEN = (2 * t) % STATES;
    localparam int unsigned PRED_ODD = PRED_EVEN + 1;
    localparam logic [1:0] OUT_EVEN = branch_bits(STATE_W'(PRED_EVEN), t >= STATES / 2);
    localparam logic [1:0] OUT_ODD = branch_bits(STATE_W'(PRED_ODD), t >= STATES / 2);

    logic [PM_W-1:0] cand_even;
    logic [PM_W-1:0] cand_odd;
    logic [PM_W-1:0] difference;

    assign cand_even = metric[PRED_EVEN] + PM_W'(branch_s1[OUT_EVEN]);
    assign cand_odd = metric[PRED_ODD] + PM_W'(branch_s1[OUT_ODD]);
    assign difference = cand_odd - cand_even;
    assign decision[t] = !difference[PM_W-1] && difference != '0;
    assign metric_next[t] = decision[t] ? cand_odd : cand_even;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric <= '0;
      step   <= '0;
    end else if (clear) begin
      for (int s = 0; s < STATES; s++) begin
        metric[s] <= s == 0 ? '0 : PM_START;
      end
      step <= '0;
    end else if (acs_valid) begin
      metric <= metric_next;
      step   <= step + 1'b1;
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
      .we   (acs_valid),
      .waddr(step[ADDR_W-1:0]),
      .wdata(decision)
  );

  // traceback requests
  assign regular_due = acs_valid && step[3:0] == 4'(BLOCK - 1)
      && step >= PAY_STEP_W'(REGULAR_LEAD) && step < symbols - 1'b1;
  assign final_due = acs_valid && step == symbols - 1'b1;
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
