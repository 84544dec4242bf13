module itc_led_ade
  import itc_pkg::*;
#(
    parameter int unsigned FOUND_PHI_W = LED_IDX_W + LED_TSTEP_W
) (
    input logic clk,
    input logic rst_n,

    input logic sweep_fire,
    input logic sweep_abort,
    input logic sweep_busy,
    input logic sweep_commit,

    input logic [LED_TSTEP_W-1:0] tstep_ns,
    input logic [  LED_IDX_W-1:0] last_index,
    input logic [  LED_IDX_W-1:0] sb_window,

    input logic                 de_valid,
    input logic                 de_bit,
    input logic [LED_IDX_W-1:0] de_index,
    input logic                 de_first_pass,
    input logic                 de_last_pass,
    input logic                 de_last_pair,
    input logic                 de_upward,

    input  led_rd_req_t ctl_led_rd,
    output led_rd_rsp_t led_ctl_rd,

    output logic                   done,
    output logic [  LED_IDX_W-1:0] found_index,
    output logic [FOUND_PHI_W-1:0] found_phase,
    output logic [  LED_IDX_W-1:0] max_index,
    output logic [  LED_ADE_W-1:0] max_value
);

  localparam int unsigned WORDS = 128;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned PER_WORD = 8;
  localparam int unsigned SLOT_W = $clog2(PER_WORD);
  localparam int unsigned COUNTS_W = PER_WORD * LED_ADE_W;
  localparam int unsigned POSITIONS_W = LED_IDX_W + 1;
  localparam logic [LED_IDX_W-1:0] RUN_FULL = '1;

  typedef logic [PER_WORD-1:0][LED_ADE_W-1:0] counts_t;

  // ram port
  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  // bits above the eight counts are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WORD_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  counts_t ram_counts;

  // memory state
  logic memory_valid;
  logic [POSITIONS_W-1:0] positions;
  logic fill_restart;

  // first pass word assembly
  counts_t fill_word;
  counts_t fill_next;

  // read-modify-write
  logic fill_write;
  logic update_read;
  logic valid_s1;
  logic read_s1;
  logic [LED_IDX_W-1:0] index_s1;
  logic bit_s1;
  logic last_pass_s1;
  logic last_pair_s1;
  logic upward_s1;
  logic [LED_ADE_W-1:0] count_s1;
  counts_t update_word_s1;
  logic update_write;
  logic candidate_s2;
  logic last_pair_s2;
  logic upward_s2;
  logic [LED_ADE_W-1:0] count_s2;
  logic [LED_IDX_W-1:0] index_s2;
  logic max_valid;
  logic max_take;

  // searchback
  logic searching;
  logic [ADDR_W-1:0] search_word;
  logic [ADDR_W-1:0] max_word;
  logic search_read;
  logic search_last;
  logic [LED_ADE_W-1:0] threshold;
  logic read_valid_s1;
  logic read_last_s1;
  logic [ADDR_W-1:0] read_word_s1;
  logic [PER_WORD-1:0] above_s2;
  logic above_valid_s2;
  logic above_last_s2;
  logic [ADDR_W-1:0] above_word_s2;
  logic [LED_IDX_W-1:0] run;
  logic [FOUND_PHI_W-1:0] word_phase;
  logic [PER_WORD-1:0] near;
  logic [PER_WORD-1:0] need_run;
  logic [PER_WORD-1:0][LED_IDX_W-1:0] run_threshold;
  logic [PER_WORD-1:0][FOUND_PHI_W-1:0] slot_phase;
  logic [PER_WORD-1:0] cluster_start;
  logic [PER_WORD-1:0] inside_block;
  logic any_start;
  logic [SLOT_W-1:0] start_slot;
  logic any_above;
  logic [SLOT_W-1:0] above_slot;
  logic [LED_IDX_W-1:0] run_step;

  // readout
  logic read_request;
  logic readout_s1;
  logic error_s1;
  logic [LED_IDX_W-1:0] readout_index_s1;
  logic readout_s2;
  logic error_s2;
  logic [LED_IDX_W-1:0] readout_index_s2;

  itc_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign ram_counts = counts_t'(ram_rdata[COUNTS_W-1:0]);

  // cleared at the fire and set after the report cycle, so an abort before the
  // fire leaves the counts of the previous sweep readable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_valid <= 1'b0;
    end else if (sweep_fire) begin
      memory_valid <= 1'b0;
    end else if (sweep_commit) begin
      memory_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      positions <= '0;
    end else if (sweep_fire) begin
      positions <= POSITIONS_W'(last_index) + POSITIONS_W'(1);
    end
  end

  // pass 0 writes whole words from the assembly register
  assign fill_write = de_valid && de_first_pass && !sweep_abort;
  assign update_read = de_valid && !de_first_pass && !sweep_abort;

  // a downward first pass enters each word at its top slot, or at position N - 1
  assign fill_restart = de_upward ? de_index[SLOT_W-1:0] == '0
                                  : de_index[SLOT_W-1:0] == '1 || de_index == last_index;

  always_comb begin
    fill_next = fill_restart ? '0 : fill_word;
    fill_next[de_index[SLOT_W-1:0]] = LED_ADE_W'(de_bit);
  end

  always_ff @(posedge clk) begin
    if (fill_write) begin
      fill_word <= fill_next;
    end
  end

  // later passes read, add and write back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= de_valid && !sweep_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (de_valid) begin
      read_s1      <= !de_first_pass;
      index_s1     <= de_index;
      bit_s1       <= de_bit;
      last_pass_s1 <= de_last_pass;
      last_pair_s1 <= de_last_pair;
      upward_s1    <= de_upward;
    end
  end

  always_comb begin
    count_s1 = LED_ADE_W'(bit_s1);
    if (read_s1) begin
      count_s1 = ram_counts[index_s1[SLOT_W-1:0]] + LED_ADE_W'(bit_s1);
    end
    update_word_s1 = ram_counts;
    update_word_s1[index_s1[SLOT_W-1:0]] = count_s1;
  end

  assign update_write = valid_s1 && read_s1 && !sweep_abort;

  // maximum over the last pass, lowest index on a tie
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_s2 <= 1'b0;
      last_pair_s2 <= 1'b0;
    end else begin
      candidate_s2 <= valid_s1 && last_pass_s1 && !sweep_abort;
      last_pair_s2 <= valid_s1 && last_pair_s1 && !sweep_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      count_s2  <= count_s1;
      index_s2  <= index_s1;
      upward_s2 <= upward_s1;
    end
  end

  assign max_take = candidate_s2
                    && (!max_valid || (upward_s2 ? count_s2 > max_value : count_s2 >= max_value));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_valid <= 1'b0;
      max_value <= '0;
      max_index <= '0;
    end else if (sweep_fire) begin
      max_valid <= 1'b0;
      max_value <= '0;
      max_index <= '0;
    end else if (max_take) begin
      max_valid <= 1'b1;
      max_value <= count_s2;
      max_index <= index_s2;
    end
  end

  // searchback constants
  always_ff @(posedge clk) begin
    if (sweep_fire) begin
      for (int slot = 0; slot < PER_WORD; slot++) begin
        near[slot]          <= slot != 0 && LED_IDX_W'(slot) <= sb_window;
        need_run[slot]      <= sb_window > LED_IDX_W'(slot);
        run_threshold[slot] <= sb_window - LED_IDX_W'(slot);
        slot_phase[slot]    <= FOUND_PHI_W'(tstep_ns) * FOUND_PHI_W'(slot);
      end
    end
  end

  // searchback read stream, words 0 to the word of the maximum
  assign max_word = max_index[LED_IDX_W-1:SLOT_W];
  assign search_read = searching && !sweep_abort;
  assign search_last = search_word == max_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searching   <= 1'b0;
      search_word <= '0;
    end else if (sweep_abort || sweep_fire) begin
      searching   <= 1'b0;
      search_word <= '0;
    end else if (last_pair_s2) begin
      searching   <= 1'b1;
      search_word <= '0;
    end else if (search_read) begin
      searching   <= !search_last;
      search_word <= search_word + ADDR_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (last_pair_s2) begin
      threshold <= (max_take ? count_s2 : max_value) - LED_ADE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= search_read;
    end
  end

  always_ff @(posedge clk) begin
    if (search_read) begin
      read_last_s1 <= search_last;
      read_word_s1 <= search_word;
    end
  end

  // above the threshold, up to the maximum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_valid_s2 <= 1'b0;
    end else begin
      above_valid_s2 <= read_valid_s1 && !sweep_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      above_last_s2 <= read_last_s1;
      above_word_s2 <= read_word_s1;
      for (int slot = 0; slot < PER_WORD; slot++) begin
        above_s2[slot] <= (max_value == '0 || ram_counts[slot] >= threshold)
                          && {read_word_s1, SLOT_W'(slot)} <= max_index;
      end
    end
  end

  // cluster start: above, with the window behind it clear
  always_comb begin
    for (int slot = 0; slot < PER_WORD; slot++) begin
      inside_block[slot] = 1'b0;
      for (int previous = 0; previous < slot; previous++) begin
        if (above_s2[previous] && near[slot-previous]) begin
          inside_block[slot] = 1'b1;
        end
      end
      cluster_start[slot] = above_s2[slot] && !inside_block[slot]
                            && (!need_run[slot] || run >= run_threshold[slot]);
    end
  end

  always_comb begin
    any_start  = 1'b0;
    start_slot = '0;
    any_above  = 1'b0;
    above_slot = '0;
    for (int slot = 0; slot < PER_WORD; slot++) begin
      if (cluster_start[slot]) begin
        any_start  = 1'b1;
        start_slot = SLOT_W'(slot);
      end
      if (above_s2[slot]) begin
        any_above  = 1'b1;
        above_slot = SLOT_W'(slot);
      end
    end
  end

  // below-threshold positions since the last above one, starting full so that
  // positions before index 0 count as below
  assign run_step = run > RUN_FULL - LED_IDX_W'(PER_WORD) ? RUN_FULL : run + LED_IDX_W'(PER_WORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run        <= RUN_FULL;
      word_phase <= '0;
    end else if (last_pair_s2) begin
      run        <= RUN_FULL;
      word_phase <= '0;
    end else if (above_valid_s2) begin
      run        <= any_above ? LED_IDX_W'(PER_WORD - 1) - LED_IDX_W'(above_slot) : run_step;
      word_phase <= word_phase + FOUND_PHI_W'({tstep_ns, SLOT_W'(0)});
    end
  end

  always_ff @(posedge clk) begin
    if (last_pair_s2) begin
      found_index <= '0;
      found_phase <= '0;
    end else if (above_valid_s2 && any_start) begin
      found_index <= {above_word_s2, start_slot};
      found_phase <= word_phase + slot_phase[start_slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= above_valid_s2 && above_last_s2 && !sweep_abort;
    end
  end

  // register window readout, refused while a sweep owns the memory
  assign read_request = ctl_led_rd.req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_s1 <= 1'b0;
      readout_s2 <= 1'b0;
    end else begin
      readout_s1 <= read_request;
      readout_s2 <= readout_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_request) begin
      error_s1         <= sweep_busy || !memory_valid;
      readout_index_s1 <= ctl_led_rd.index;
    end
    if (readout_s1) begin
      error_s2         <= error_s1;
      readout_index_s2 <= readout_index_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      led_ctl_rd <= '0;
    end else begin
      led_ctl_rd.valid <= readout_s2;
      led_ctl_rd.err   <= readout_s2 && error_s2;
      if (readout_s2 && !error_s2 && POSITIONS_W'(readout_index_s2) < positions) begin
        led_ctl_rd.data <= ram_counts[readout_index_s2[SLOT_W-1:0]];
      end else begin
        led_ctl_rd.data <= '0;
      end
    end
  end

  // ram port, one user per cycle by construction
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (fill_write) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = de_index[LED_IDX_W-1:SLOT_W];
      ram_wdata = WORD_W'(fill_next);
    end else if (update_read) begin
      ram_en   = 1'b1;
      ram_addr = de_index[LED_IDX_W-1:SLOT_W];
    end else if (update_write) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = index_s1[LED_IDX_W-1:SLOT_W];
      ram_wdata = WORD_W'(update_word_s1);
    end else if (search_read) begin
      ram_en   = 1'b1;
      ram_addr = search_word;
    end else if (readout_s1 && !error_s1) begin
      ram_en   = 1'b1;
      ram_addr = readout_index_s1[LED_IDX_W-1:SLOT_W];
    end
  end

endmodule
