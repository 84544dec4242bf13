module itc_dem_vit_fv
  import itc_pkg::*;
#(
    // the cover job shortens the step spacing to reach the end of a payload in a short trace,
    // down to the four cycles of add-compare-select per step
    parameter int unsigned STEP_GAP_MIN = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                        clear,
    input logic      [PAY_BYTES_W-1:0] bytes,
    input dem_soft_t                   soft_vit_pair
);

  localparam int unsigned GAP_W = 5;
  localparam int unsigned AGE_W = 9;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int unsigned CRC_BYTES = 4;
  localparam int unsigned TAIL_STEPS = 6;
  localparam int unsigned BLOCK = 16;
  localparam int unsigned TRACE_DEPTH = 96;
  localparam int unsigned REGULAR_LEAD = BLOCK + TRACE_DEPTH - 1;
  localparam int unsigned ACS_ROUNDS = 4;

  logic [PAY_STEP_W-1:0] symbols;
  logic                  vit_byte_valid;
  logic [           7:0] vit_byte_index;
  logic [           7:0] vit_byte_data;
  logic                  vit_byte_last;

  // the step count as itc_dem forms it
  assign symbols = PAY_STEP_W'({8'(bytes) + 8'(CRC_BYTES), 3'b000}) + PAY_STEP_W'(TAIL_STEPS);

  itc_dem_vit u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .symbols       (symbols),
      .bytes         (bytes),
      .soft_vit_pair (soft_vit_pair),
      .vit_byte_valid(vit_byte_valid),
      .vit_byte_index(vit_byte_index),
      .vit_byte_data (vit_byte_data),
      .vit_byte_last (vit_byte_last)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // a payload holds its byte count from the clear and brings one soft pair per step, at least
  // 16 cycles apart, and no more steps than its layout has
  logic [PAY_BYTES_W-1:0] bytes_q;
  logic [      GAP_W-1:0] gap_q;
  logic [ PAY_STEP_W-1:0] pairs_q;

  always_ff @(posedge clk) begin
    bytes_q <= bytes;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q   <= GAP_W'(STEP_GAP_MIN);
      pairs_q <= '0;
    end else if (clear) begin
      gap_q   <= GAP_W'(STEP_GAP_MIN);
      pairs_q <= '0;
    end else if (soft_vit_pair.valid) begin
      gap_q   <= GAP_W'(1);
      pairs_q <= pairs_q + 1'b1;
    end else if (gap_q != GAP_W'(STEP_GAP_MIN)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  always_comb begin
    if (!init_q && !clear) assume (bytes == bytes_q);
    if (soft_vit_pair.valid && !clear) begin
      assume (gap_q == GAP_W'(STEP_GAP_MIN) && pairs_q < symbols);
    end
  end

  // bytes issued, and the age of the last traceback request
  logic [           7:0] expected_q;
  logic [           7:0] last_byte;
  logic                  due;
  logic                  due_seen_q;
  logic [     AGE_W-1:0] age_q;
  logic [PAY_STEP_W-1:0] trace_start_q;

  assign last_byte = 8'(bytes) + 8'(CRC_BYTES - 1);
  assign due       = u_dut.regular_due || u_dut.final_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      due_seen_q <= 1'b0;
      age_q      <= AGE_MAX;
    end else if (clear) begin
      expected_q <= '0;
      due_seen_q <= 1'b0;
      age_q      <= AGE_MAX;
    end else begin
      if (vit_byte_valid) expected_q <= expected_q + 1'b1;
      if (due) begin
        due_seen_q <= 1'b1;
        age_q      <= AGE_W'(1);
      end else if (age_q != AGE_MAX) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.take_queue) begin
      trace_start_q <= u_dut.queue_start;
    end
  end

  always_comb begin
    if (rst_n && !init_q && !clear) begin
      // indices from 0 up to the last CRC byte, each once and in order
      if (vit_byte_valid) assert (vit_byte_index == expected_q && expected_q <= last_byte);
      assert (vit_byte_last == (vit_byte_valid && vit_byte_index == last_byte));

      // a traceback request never finds the queue taken
      if (due) assert (!u_dut.queue_valid || u_dut.take_queue);
    end
  end

  // the schedule of the decoder against the bookkeeping, which makes the proof inductive
  logic [PAY_STEP_W-1:0] step_seen;
  logic [PAY_STEP_W-1:0] low_expected;
  logic [           8:0] issued;
  logic                  idle;
  logic                  tracing;
  logic                  emitting;

  assign step_seen = u_dut.step < symbols - 1'b1 ? u_dut.step : symbols - 1'b1;
  assign low_expected = step_seen > PAY_STEP_W'(REGULAR_LEAD)
      ? (step_seen - PAY_STEP_W'(TRACE_DEPTH)) & ~PAY_STEP_W'(BLOCK - 1) : '0;
  assign issued = 9'(expected_q) + 9'(vit_byte_valid);
  assign idle = u_dut.state == 2'd0;
  assign tracing = u_dut.state == 2'd1;
  assign emitting = u_dut.state == 2'd2;

  always_comb begin
    if (rst_n && !init_q && !clear) begin
      assert (32'(u_dut.step) + 32'(u_dut.acs_busy) == 32'(pairs_q) && pairs_q <= symbols);
      if (u_dut.acs_busy) begin
        assert (32'(u_dut.acs_round) + 1 == 32'(gap_q));
      end else if (pairs_q != '0 && STEP_GAP_MIN > ACS_ROUNDS) begin
        assert (32'(gap_q) > ACS_ROUNDS);
      end
      assert (u_dut.next_low == low_expected);
      assert (u_dut.state != 2'd3);
      if (idle) assert (!u_dut.reading && !u_dut.word_valid);
      if (!due_seen_q) begin
        assert (idle && !u_dut.queue_valid && issued == '0 && u_dut.next_low == '0);
      end
      assert (gap_q != '0 && gap_q <= GAP_W'(STEP_GAP_MIN));
      if (due_seen_q) begin
        assert (pairs_q > u_dut.queue_start);
        assert (u_dut.queue_start == (u_dut.step == symbols ? symbols - 1'b1
                                      : u_dut.next_low + PAY_STEP_W'(REGULAR_LEAD - BLOCK)));
      end
      if (due_seen_q && age_q != AGE_MAX) begin
        assert (32'(age_q) + ACS_ROUNDS >= 32'(gap_q)
                + STEP_GAP_MIN * (32'(pairs_q) - 32'(u_dut.queue_start) - 1));
      end

      // the final request is queued or taken once the last step is in
      if (u_dut.step == symbols) begin
        assert (u_dut.queue_valid ? u_dut.queue_final : u_dut.trace_final);
      end else begin
        assert (!(u_dut.queue_valid && u_dut.queue_final) && (idle || !u_dut.trace_final));
      end

      // queue
      if (u_dut.queue_valid) begin
        assert (issued == 9'(u_dut.queue_low >> 3) || !idle);
        if (u_dut.queue_final) begin
          assert (u_dut.queue_low == u_dut.next_low && u_dut.queue_start == symbols - 1'b1);
          assert (u_dut.step == symbols);
        end else begin
          assert (idle && age_q == AGE_W'(1));
          assert (u_dut.queue_low + PAY_STEP_W'(BLOCK) == u_dut.next_low);
          assert (u_dut.queue_start == u_dut.queue_low + PAY_STEP_W'(REGULAR_LEAD));
        end
      end
      if (idle && !u_dut.queue_valid && due_seen_q) begin
        if (u_dut.step == symbols) begin
          assert (issued == 9'(last_byte) + 9'd1);
        end else begin
          assert (issued == 9'(u_dut.next_low >> 3));
        end
      end

      // traceback in progress
      if (!idle) begin
        assert (u_dut.trace_low[2:0] == '0);
        if (u_dut.trace_final) begin
          assert (u_dut.trace_low == u_dut.next_low && trace_start_q == symbols - 1'b1);
          assert (!u_dut.queue_valid && u_dut.step == symbols);
        end else begin
          assert (u_dut.trace_low + PAY_STEP_W'(BLOCK) == u_dut.next_low);
          assert (trace_start_q == u_dut.trace_low + PAY_STEP_W'(REGULAR_LEAD));
          assert (!u_dut.queue_valid || u_dut.queue_final);
        end
      end
      if (tracing) begin
        assert (issued == 9'(u_dut.trace_low >> 3));
        assert (u_dut.reading || u_dut.word_valid);
        if (u_dut.reading) begin
          assert (u_dut.read_step >= u_dut.trace_low && u_dut.read_step <= trace_start_q);
          if (u_dut.word_valid)
            assert (u_dut.word_step == u_dut.read_step + 1'b1);
            else assert (u_dut.read_step == trace_start_q);
          if (!u_dut.trace_final && !u_dut.queue_valid) begin
            assert (32'(age_q) == 32'(trace_start_q) - 32'(u_dut.read_step) + 2);
          end
        end else begin
          assert (u_dut.word_step == u_dut.trace_low);
          if (!u_dut.trace_final && !u_dut.queue_valid) begin
            assert (32'(age_q) == 32'(trace_start_q) - 32'(u_dut.trace_low) + 3);
          end
        end
      end
      if (emitting) begin
        assert (!u_dut.reading && !u_dut.word_valid);
        assert (issued == 9'(u_dut.emit_index));
        assert (u_dut.emit_index >= 8'(u_dut.trace_low >> 3));
        assert (u_dut.emit_index <= u_dut.emit_end);
        if (u_dut.trace_final) begin
          assert (u_dut.emit_end == last_byte);
        end else begin
          assert (u_dut.emit_end == 8'(u_dut.trace_low >> 3) + 8'd1);
          if (!u_dut.queue_valid)
            assert (32'(age_q) == 32'(trace_start_q) - 32'(u_dut.trace_low) + 4
                  + 32'(u_dut.emit_index) - 32'(u_dut.trace_low >> 3));
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n && !init_q) begin
      cover (u_dut.final_due && bytes == 7'd0);
      cover (u_dut.take_queue && u_dut.queue_final && bytes == 7'd0);
    end
  end

endmodule
