module itc_sts_chan_fv
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic                    abort,
    input logic [STS_BLOCKS_W-1:0] blocks,
    input logic [       AES_W-1:0] counter_init,

    input logic             core_free,
    input logic             core_finish,
    input logic [AES_W-1:0] core_noise,
    input logic             take
);

  logic                  core_grant;
  logic                  core_done;
  logic      [AES_W-1:0] core_block;
  logic                  core_request;
  logic      [AES_W-1:0] core_counter;
  sts_code_t             code;

  itc_sts_chan u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .abort       (abort),
      .blocks      (blocks),
      .counter_init(counter_init),
      .core_grant  (core_grant),
      .core_done   (core_done),
      .core_block  (core_block),
      .core_request(core_request),
      .core_counter(core_counter),
      .take        (take),
      .code        (code)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // core with any latency, shared with another channel, encrypting as the identity so that
  // each code shows its counter
  logic             job_q;
  logic [AES_W-1:0] job_counter_q;
  logic             done_q;

  assign core_grant = core_request && core_free && !job_q && !start && !abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q  <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= job_q && core_finish && !start && !abort;
      if (core_grant) begin
        job_q <= 1'b1;
      end else if (start || abort || core_finish) begin
        job_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (core_grant) begin
      job_counter_q <= core_counter;
    end
  end

  assign core_done  = done_q;
  assign core_block = done_q ? job_counter_q : core_noise;

  // the active configuration holds during an operation, and the receiver takes valid codes only
  logic                    running_q;
  logic [STS_BLOCKS_W-1:0] blocks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (abort) begin
      running_q <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    blocks_q <= blocks;
  end

  always_comb begin
    assume (32'(blocks) <= STS_BLOCKS_MAX);
    if (running_q && !start) assume (blocks == blocks_q);
    if (take) assume (code.valid && !start && !abort);
  end

  // blocks issued and taken since the start, and the starting counter
  logic [STS_BLOCKS_W-1:0] issued_q;
  logic [STS_BLOCKS_W-1:0] taken_q;
  logic [       AES_W-1:0] first_counter_q;
  logic [       AES_W-1:0] taken_counter;
  logic [       AES_W-1:0] issued_counter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      taken_q  <= '0;
    end else if (start && !abort) begin
      issued_q <= '0;
      taken_q  <= '0;
    end else begin
      if (core_grant) issued_q <= issued_q + 1'b1;
      if (take) taken_q <= taken_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      first_counter_q <= counter_init;
    end
  end

  assign issued_counter = first_counter_q + AES_W'(issued_q);
  assign taken_counter  = first_counter_q + AES_W'(taken_q);

  always_comb begin
    if (rst_n && !init_q) begin
      // counters C0 + b in order, each once, and only K of them
      if (core_grant) begin
        assert (running_q && core_counter == issued_counter && issued_q < blocks);
      end

      // codes in block order, each the one of its counter, none beyond K
      if (code.valid) begin
        assert (running_q && code.block == taken_q && (taken_q < blocks || start));
        for (int k = 0; k < CODE_LEN_MAX; k++) begin
          assert (code.neg[k] == taken_counter[AES_W-1-k]);
        end
      end
      if (running_q && !start) assert (taken_q <= issued_q && issued_q <= blocks);

      // every issued block is taken, waiting as the code or in the core
      if (running_q) begin
        assert (32'(issued_q) == 32'(taken_q) + 32'(code.valid) + 32'(u_dut.in_flight));
        if (u_dut.in_flight) assert (job_q || done_q);
        if (job_q || done_q) assert (u_dut.in_flight);
        assert (!(job_q && done_q));
      end
      if (!running_q) assert (!code.valid && !core_request && !u_dut.active && !u_dut.in_flight);
      if (!running_q) assert (!job_q && !done_q);
    end
  end

  // the counter words with their pending carries, which makes the proof inductive
  logic [AES_W-1:0] counter_pending;

  always_comb begin
    counter_pending = core_counter;
    if (u_dut.carry[1]) counter_pending = counter_pending + (AES_W'(1) << 32);
    if (u_dut.carry[2]) counter_pending = counter_pending + (AES_W'(1) << 64);
    if (u_dut.carry[3]) counter_pending = counter_pending + (AES_W'(1) << 96);
  end

  always_comb begin
    if (rst_n && !init_q && running_q) begin
      assert (u_dut.issued == issued_q);
      if (!start) assert (u_dut.active == (blocks != '0));
      assert (counter_pending == issued_counter);
      if (job_q || done_q) assert (job_counter_q == issued_counter - 1'b1);
      if (code.valid) assert (u_dut.code_block == issued_q - 1'b1);
    end
  end

  // reachability
  always_comb begin
    if (rst_n && !init_q) begin
      cover (take && code.block == 7'd2 && blocks == 7'd3);
      cover (core_grant && core_counter[31:0] == '0 && issued_q == 7'd1);
      cover (start && code.valid);
    end
  end

endmodule
