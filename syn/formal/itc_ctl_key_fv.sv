module itc_ctl_key_fv
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         reg_key_write,
    input logic [$clog2(KEY_WORDS)-1:0] reg_key_index,
    input logic [           WORD_W-1:0] reg_wdata,
    input logic [           WORD_W-1:0] reg_wmask,
    input logic [     STS_BLOCKS_W-1:0] reg_key_blocks,

    input logic command,
    input logic command_rx,
    input logic command_turn,
    input logic other_checks_ok,

    input logic [AES_W-1:0] watch
);

  localparam int unsigned MARK_W = AES_W + 1;
  localparam logic [MARK_W-1:0] COUNTER_END = MARK_W'(1) << AES_W;

  sts_key_t ctl_sts_key;
  logic     key_seq_rx_ok;
  logic     key_seq_tx_ok;
  logic     key_seq_turn_ok;
  logic     seq_key_load;
  logic     seq_key_rx_range;

  itc_ctl_key u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_key_write   (reg_key_write),
      .reg_key_index   (reg_key_index),
      .reg_wdata       (reg_wdata),
      .reg_wmask       (reg_wmask),
      .reg_key_blocks  (reg_key_blocks),
      .seq_key_load    (seq_key_load),
      .seq_key_rx_range(seq_key_rx_range),
      .ctl_sts_key     (ctl_sts_key),
      .key_seq_rx_ok   (key_seq_rx_ok),
      .key_seq_tx_ok   (key_seq_tx_ok),
      .key_seq_turn_ok (key_seq_turn_ok)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // sequencer judging receive, transmit and turnaround starts as itc_ctl_seq does
  logic key_ok;
  logic accept;

  assign key_ok = command_rx ? key_seq_rx_ok : command_turn ? key_seq_turn_ok : key_seq_tx_ok;
  assign accept = command && other_checks_ok && key_ok;
  assign seq_key_load = accept;
  assign seq_key_rx_range = accept && (command_rx || command_turn);

  always_comb begin
    if (command_rx) assume (!command_turn);
  end

  // a command is judged three or more cycles after the last staging write or reset, and two
  // accepted starts are never in adjacent cycles
  logic [1:0] write_history_q;
  logic [STS_BLOCKS_W-1:0] blocks_q1;
  logic [STS_BLOCKS_W-1:0] blocks_q2;
  logic load_q;

  always_ff @(posedge clk) begin
    write_history_q <= {write_history_q[0], reg_key_write || !rst_n};
    blocks_q1       <= reg_key_blocks;
    blocks_q2       <= blocks_q1;
    load_q          <= seq_key_load && rst_n;
  end

  always_comb begin
    if (command) begin
      assume (!init_q && !reg_key_write && write_history_q == '0);
      assume (reg_key_blocks == blocks_q1 && reg_key_blocks == blocks_q2);
      assume (!load_q);
    end
  end

  // independent copy of the staging counters
  logic [KEY_WORDS-1:0][WORD_W-1:0] words_q;
  logic [   MARK_W-1:0]             tx_start;
  logic [   MARK_W-1:0]             rx_start;
  logic [   MARK_W-1:0]             tx_end;
  logic [   MARK_W-1:0]             rx_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
    end else if (reg_key_write) begin
      words_q[reg_key_index] <= (words_q[reg_key_index] & ~reg_wmask) | reg_wdata;
    end
  end

  always_comb begin
    if (reg_key_write) assume (32'(reg_key_index) < KEY_WORDS);
  end

  assign tx_start = MARK_W'(words_q[2*COUNTER_WORDS-1:COUNTER_WORDS]);
  assign rx_start = MARK_W'(words_q[3*COUNTER_WORDS-1:2*COUNTER_WORDS]);
  assign tx_end   = tx_start + MARK_W'(reg_key_blocks);
  assign rx_end   = rx_start + MARK_W'(reg_key_blocks);

  // the mark as the interface specification defines it
  logic [MARK_W-1:0] mark_q;
  logic              key_clear;

  assign key_clear = reg_key_write && 32'(reg_key_index) < KEY_SECRET_WORDS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else if (key_clear) begin
      mark_q <= '0;
    end else if (seq_key_load && reg_key_blocks != '0) begin
      mark_q <= seq_key_rx_range ? rx_end : tx_end;
    end
  end

  // one counter value, watched from its first use to the next key write
  logic [ AES_W-1:0] watch_q;
  logic [MARK_W-1:0] watch_wide;
  logic              watch_in_tx;
  logic              watch_in_rx;
  logic              watch_used_q;

  always_ff @(posedge clk) begin
    watch_q <= watch;
  end

  always_comb begin
    if (!init_q) assume (watch == watch_q);
  end

  assign watch_wide  = MARK_W'(watch);
  assign watch_in_tx = watch_wide >= tx_start && watch_wide < tx_end;
  assign watch_in_rx = watch_wide >= rx_start && watch_wide < rx_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_used_q <= 1'b0;
    end else if (key_clear) begin
      watch_used_q <= 1'b0;
    end else if (seq_key_load && (command_rx ? watch_in_rx : command_turn ? watch_in_tx
                                  || watch_in_rx : watch_in_tx)) begin
      watch_used_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      // the checks of the interface specification at every judged command
      if (command) begin
        assert (key_seq_rx_ok == (reg_key_blocks == '0 || rx_start >= mark_q
                                  && rx_end <= COUNTER_END));
        assert (key_seq_tx_ok == (reg_key_blocks == '0 || tx_start >= mark_q
                                  && tx_end <= COUNTER_END));
        assert (key_seq_turn_ok == (reg_key_blocks == '0 || tx_start >= mark_q
                                    && tx_end <= COUNTER_END && rx_start >= tx_end
                                    && rx_end <= COUNTER_END));
      end

      // the block's mark follows the specified one
      assert (u_dut.mark_q == mark_q);

      // no counter value is used twice under one key, and no range wraps
      if (seq_key_load && reg_key_blocks != '0) begin
        if (command_rx) begin
          assert (!(watch_used_q && watch_in_rx) && rx_end <= COUNTER_END);
        end else if (command_turn) begin
          assert (!(watch_used_q && (watch_in_tx || watch_in_rx)) && !(watch_in_tx && watch_in_rx));
          assert (tx_end <= COUNTER_END && rx_end <= COUNTER_END);
        end else begin
          assert (!(watch_used_q && watch_in_tx) && tx_end <= COUNTER_END);
        end
      end

      // the active key is the staging copy of the last accepted start
      if (load_q) begin
        assert (ctl_sts_key.key == words_q[COUNTER_WORDS-1:0]);
        assert (ctl_sts_key.tx_counter == words_q[2*COUNTER_WORDS-1:COUNTER_WORDS]);
        assert (ctl_sts_key.rx_counter == words_q[3*COUNTER_WORDS-1:2*COUNTER_WORDS]);
      end

      // a used value lies below the mark, and the staging words match the copy, which makes
      // the proof inductive
      if (watch_used_q) assert (watch_wide < mark_q);
      for (int w = 0; w < KEY_WORDS; w++) begin
        assert (u_dut.key_q[w] == words_q[w]);
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n && !init_q) begin
      cover (seq_key_load && command_turn && reg_key_blocks != '0 && mark_q != '0);
      cover (command && !command_rx && !command_turn && !key_seq_tx_ok && reg_key_blocks != '0
             && mark_q != '0);
      cover (watch_used_q && command && command_rx && !key_seq_rx_ok);
    end
  end

endmodule
