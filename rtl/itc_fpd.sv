module itc_fpd
  import itc_pkg::*;
  import itc_fpd_fir_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // only some fields are read
    input rx_cfg_t     ctl_rx_cfg,
    input cmd_t        ctl_rx_cmd,
    input cir_status_t cir_fpd_status,
    /* verilator lint_on UNUSEDSIGNAL */

    output cir_rd_req_t fpd_cir_rd,
    input  cir_rd_rsp_t cir_fpd_rd,

    output fpd_result_t fpd_unit_result,
    output fpd_result_t fpd_sts_result,
    output fpd_chan_t   fpd_dem_chan
);

  localparam int unsigned SLOT_W = $clog2(CIR_TAPS_PER_WORD);
  localparam int unsigned INDEX_W = CODE_LEN_W + 1;
  localparam int unsigned NOISE_LOG2_W = $bits(ctl_rx_cfg.fpd.noise_log2);
  localparam int unsigned SUM_W = MAG_W + 3;
  localparam int unsigned NOISE_W = MAG_W + 8;
  localparam int unsigned FLIGHT = CIR_RD_LATENCY + 4;
  localparam int unsigned WINDOW_LEAD = 4;
  // sequence taps this close ahead of the peak keep the preamble fraction, because the block sidelobes
  // lie a whole chip away
  localparam int unsigned NEAR_TAPS = 5;
  localparam int unsigned DIST_W = TAP_W + 2;
  // interpolator start to done: an I and a Q cycle per position, the product pipeline, the divide
  // steps, and one cycle each to leave idle, flag the search, set up and finish
  localparam int unsigned INTERP_POSITIONS = 26;
  localparam int unsigned INTERP_PIPE_STAGES = 8;
  localparam int unsigned INTERP_DIVIDE_STEPS = 4;
  localparam int unsigned INTERP_LATENCY = 2 * INTERP_POSITIONS + INTERP_PIPE_STAGES
      + INTERP_DIVIDE_STEPS + 4;
  // the result cycle of the timing rule leaves four spare cycles after the refined tap is written
  localparam int unsigned INTERP_SPARE = 4;
  localparam int unsigned INTERP_WAIT = INTERP_LATENCY + 1 + INTERP_SPARE;
  localparam int unsigned WAIT_W = $clog2(INTERP_WAIT + 1);
  localparam logic BANK_PREAMBLE = 1'b0;
  localparam logic BANK_SEQUENCE = 1'b1;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef enum logic [3:0] {
    FPD_IDLE,
    FPD_WAIT,
    FPD_PEAK,
    FPD_NOISE_SETUP,
    FPD_NOISE,
    FPD_THRESHOLD,
    FPD_SEARCH,
    FPD_VALUE_SETUP,
    FPD_VALUE,
    FPD_INTERP,
    FPD_OFFSET,
    FPD_CHAN,
    FPD_STS_WAIT,
    FPD_DONE
  } fpd_state_e;

  fpd_state_e                                     state;
  logic                                           rx_start;
  logic                                           rx_abort;
  logic                                           rx_flush;
  logic                                           pass_begin;
  logic                                           pass_issue;
  logic                                           pass_drained;
  logic                                           bank;
  logic                                           sts_seen;
  logic        [     INDEX_W-1:0]                 issue_index;
  logic        [     INDEX_W-1:0]                 issue_count;
  logic        [  CIR_ADDR_W-1:0]                 issue_addr;
  logic        [  CIR_ADDR_W-1:0]                 issue_addr_next;
  logic        [  CIR_ADDR_W-1:0]                 word_last;
  logic        [      FLIGHT-1:0]                 flight;
  logic        [CIR_RD_LATENCY:1]                 tag_valid;
  logic        [CIR_RD_LATENCY:1][CODE_LEN_W-1:0] tag_index;
  logic        [CIR_RD_LATENCY:1][CIR_ADDR_W-1:0] tag_addr;
  logic        [      WAIT_W-1:0]                 interp_count;

  // configuration
  tap_t                                           taps;
  tap_t                                           taps_half;
  tap_t                                           sb_limit;
  tap_t                                           peak_tap_cfg;
  logic        [NOISE_LOG2_W-1:0]                 noise_shift;
  logic        [NOISE_LOG2_W-1:0]                 len_msb;
  tap_t                                           sb_window;
  logic        [  CHAN_LEN_W-1:0]                 chan_length;

  // pass parameters
  logic        [      SLOT_W-1:0]                 offset;
  tap_t                                           window_last;

  // reductions
  logic                                           word_valid;
  logic        [  CIR_ADDR_W-1:0]                 word_addr;
  logic        [             1:0][     MAG_W-1:0] word_max_mag;
  logic        [             1:0][           2:0] word_max_slot;
  logic        [             1:0][     SUM_W-1:0] word_sum;
  logic                                           word_above;
  logic        [             2:0]                 word_above_slot;
  logic        [       MAG_W-1:0]                 half_mag;
  logic        [             2:0]                 half_slot;

  // pass results
  logic        [       MAG_W-1:0]                 peak_mag;
  tap_t                                           peak_tap;
  logic        [     NOISE_W-1:0]                 noise_sum;
  logic        [       MAG_W-1:0]                 noise;
  logic        [       MAG_W-1:0]                 threshold;
  logic        [       MAG_W-1:0]                 threshold_near;
  tap_t                                           near_first;
  logic                                           found;
  tap_t                                           sb_tap;
  cir_val_t    [  FIR_WINDOW-1:0]                 around;

  // interpolation
  logic                                           interp_start;
  logic                                           interp_done;
  logic signed [ FIR_CARRY_W-1:0]                 interp_carry;
  logic signed [      FRAC_W-1:0]                 interp_frac;
  tap_t                                           fp_tap;
  logic signed [      FRAC_W-1:0]                 fp_frac;
  logic        [ FIR_CARRY_W-1:0]                 fp_base;
  logic signed [      DIST_W-1:0]                 peak_distance;
  logic signed [      DIST_W-1:0]                 peak_offset;
  logic signed [      DIST_W-1:0]                 search_distance;
  logic signed [      DIST_W-1:0]                 search_offset;
  logic signed [    OFFSET_W-1:0]                 fp_offset;
  fpd_result_t                                    result_next;
  fpd_result_t                                    unit_result;
  fpd_result_t                                    sts_result;
  logic                                           unit_valid;
  logic                                           sts_valid;

  // channel window
  logic        [  CHAN_LEN_W-1:0]                 chan_index;
  logic                                           chan_issue;
  logic                                           chan_done;
  tap_t                                           chan_tap;
  logic        [CIR_RD_LATENCY:1]                 chan_tag_valid;
  logic        [CIR_RD_LATENCY:1]                 chan_tag_last;
  logic        [CIR_RD_LATENCY:1][    SLOT_W-1:0] chan_tag_slot;
  logic                                           chan_valid;
  logic                                           chan_last;
  cir_val_t                                       chan_val;

  // setup arithmetic
  logic        [         TAP_W:0]                 noise_block;
  tap_t                                           noise_start;
  tap_t                                           search_start;
  tap_t                                           around_start;
  logic        [       MAG_W-1:0]                 scale_value;
  logic        [             7:0]                 scale_factor;
  logic        [ STS_CHIPS_W-1:0]                 sequence_chips;
  logic        [             7:0]                 sequence_floor;
  logic        [             7:0]                 peak_factor;
  logic        [     MAG_W+8-1:0]                 scaled;
  logic        [     MAG_W+8-1:0]                 noise_scaled;
  logic        [       MAG_W-1:0]                 peak_part;
  logic        [       MAG_W-1:0]                 near_part;

  assign rx_start     = ctl_rx_cmd.start && !ctl_rx_cmd.abort;
  assign rx_abort     = ctl_rx_cmd.abort;
  assign rx_flush     = ctl_rx_cmd.start || ctl_rx_cmd.abort;

  assign taps         = {ctl_rx_cfg.code.len, {SLOT_W{1'b0}}};
  assign taps_half    = {1'b0, ctl_rx_cfg.code.len, {(SLOT_W - 1) {1'b0}}};
  assign peak_tap_cfg = ctl_rx_cfg.cir.peak_tap;
  assign word_last    = ctl_rx_cfg.code.len - 1'b1;
  assign sb_limit     = taps_half - 1'b1;
  assign sb_window    = (ctl_rx_cfg.fpd.sb_window > sb_limit) ? sb_limit : ctl_rx_cfg.fpd.sb_window;
  assign chan_length  = ctl_rx_cfg.fpd.chan_window;

  // noise block length 2^k, never above N/2
  always_comb begin
    len_msb = '0;
    for (int b = 0; b < CODE_LEN_W; b++) begin
      if (ctl_rx_cfg.code.len[b]) begin
        len_msb = NOISE_LOG2_W'(b);
      end
    end
  end

  assign noise_shift = (ctl_rx_cfg.fpd.noise_log2 > len_msb + NOISE_LOG2_W'(2)) ? len_msb + NOISE_LOG2_W'(2)
      : ctl_rx_cfg.fpd.noise_log2;
  assign noise_block = (TAP_W + 1)'(1) << noise_shift;

  // pass start taps, modulo N
  always_comb begin
    logic [TAP_W+1:0] sum;
    logic signed [TAP_W+1:0] diff;
    logic signed [TAP_W+1:0] lead;
    sum = (TAP_W + 2)'(peak_tap) + (TAP_W + 2)'(taps_half) - (TAP_W + 2)'(noise_block >> 1);
    noise_start = (sum >= (TAP_W + 2)'(taps)) ? TAP_W'(sum - (TAP_W + 2)'(taps)) : TAP_W'(sum);
    diff = $signed((TAP_W + 2)'(peak_tap)) - $signed((TAP_W + 2)'(sb_window));
    search_start = diff[TAP_W+1] ? TAP_W'(diff + $signed((TAP_W + 2)'(taps))) : TAP_W'(diff);
    lead = $signed((TAP_W + 2)'(sb_tap)) - $signed((TAP_W + 2)'(WINDOW_LEAD));
    around_start = lead[TAP_W+1] ? TAP_W'(lead + $signed((TAP_W + 2)'(taps))) : TAP_W'(lead);
  end

  // pass and window reads
  assign pass_issue = state inside {FPD_PEAK, FPD_NOISE, FPD_SEARCH, FPD_VALUE}
      && issue_index < issue_count;
  assign issue_addr_next = (issue_addr == word_last) ? '0 : issue_addr + 1'b1;
  assign pass_drained = !pass_issue && flight == '0;

  // a start loads a new window length, so no read may follow it
  assign chan_issue = state == FPD_CHAN && chan_index < chan_length && !rx_flush;
  assign chan_done = (state == FPD_CHAN && chan_index >= chan_length) || state == FPD_STS_WAIT;
  assign pass_begin = (state == FPD_WAIT && cir_fpd_status.acc_done)
      || (chan_done && (sts_seen || cir_fpd_status.sts_done));

  always_comb begin
    fpd_cir_rd = '0;
    if (chan_issue) begin
      fpd_cir_rd.req  = 1'b1;
      fpd_cir_rd.bank = BANK_PREAMBLE;
      fpd_cir_rd.addr = chan_tap[TAP_W-1:SLOT_W];
    end else begin
      fpd_cir_rd.req  = pass_issue;
      fpd_cir_rd.bank = bank;
      fpd_cir_rd.addr = issue_addr;
    end
  end

  // a start drops the reads in flight like an abort, because it may come while the passes run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight         <= '0;
      tag_valid      <= '0;
      chan_tag_valid <= '0;
    end else begin
      flight            <= rx_flush ? '0 : {flight[FLIGHT-2:0], pass_issue};
      tag_valid[1]      <= pass_issue && !rx_flush;
      chan_tag_valid[1] <= chan_issue;
      for (int s = 2; s <= CIR_RD_LATENCY; s++) begin
        tag_valid[s]      <= tag_valid[s-1] && !rx_flush;
        chan_tag_valid[s] <= chan_tag_valid[s-1] && !rx_flush;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_issue) begin
      tag_addr[1]  <= issue_addr;
      tag_index[1] <= issue_index[CODE_LEN_W-1:0];
    end
    if (chan_issue) begin
      chan_tag_slot[1] <= chan_tap[SLOT_W-1:0];
      chan_tag_last[1] <= chan_index == chan_length - 1'b1;
    end
    for (int s = 2; s <= CIR_RD_LATENCY; s++) begin
      if (tag_valid[s-1]) begin
        tag_addr[s]  <= tag_addr[s-1];
        tag_index[s] <= tag_index[s-1];
      end
      if (chan_tag_valid[s-1]) begin
        chan_tag_slot[s] <= chan_tag_slot[s-1];
        chan_tag_last[s] <= chan_tag_last[s-1];
      end
    end
  end

  // sequence done may come while the preamble work still runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_seen <= 1'b0;
    end else if (rx_flush) begin
      sts_seen <= 1'b0;
    end else if (state != FPD_IDLE && cir_fpd_status.sts_done) begin
      sts_seen <= 1'b1;
    end
  end

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= FPD_IDLE;
      bank         <= BANK_PREAMBLE;
      issue_index  <= '0;
      issue_count  <= '0;
      issue_addr   <= '0;
      offset       <= '0;
      window_last  <= '0;
      interp_count <= '0;
      chan_index   <= '0;
      unit_valid   <= 1'b0;
      sts_valid    <= 1'b0;
    end else if (rx_abort) begin
      state      <= FPD_IDLE;
      unit_valid <= 1'b0;
      sts_valid  <= 1'b0;
    end else if (rx_start) begin
      state      <= FPD_WAIT;
      bank       <= BANK_PREAMBLE;
      unit_valid <= 1'b0;
      sts_valid  <= 1'b0;
    end else begin
      unit_valid <= 1'b0;
      sts_valid  <= 1'b0;
      if (pass_issue) begin
        issue_index <= issue_index + 1'b1;
        issue_addr  <= issue_addr_next;
      end
      if (pass_begin) begin
        state       <= FPD_PEAK;
        bank        <= chan_done ? BANK_SEQUENCE : BANK_PREAMBLE;
        issue_index <= '0;
        issue_count <= INDEX_W'(ctl_rx_cfg.code.len);
        issue_addr  <= '0;
        offset      <= '0;
        window_last <= taps - 1'b1;
      end else begin
        unique case (state)
          FPD_PEAK: begin
            if (pass_drained) begin
              state <= FPD_NOISE_SETUP;
            end
          end
          FPD_NOISE_SETUP: begin
            state <= FPD_NOISE;
            issue_index <= '0;
            issue_count <= INDEX_W'((TAP_W + 1)'(noise_start[SLOT_W-1:0]) + noise_block
                + (TAP_W + 1)'(CIR_TAPS_PER_WORD - 1) >> SLOT_W);
            issue_addr <= noise_start[TAP_W-1:SLOT_W];
            offset <= noise_start[SLOT_W-1:0];
            window_last <= TAP_W'(noise_block - 1'b1);
          end
          FPD_NOISE: begin
            if (pass_drained) begin
              state <= FPD_THRESHOLD;
            end
          end
          FPD_THRESHOLD: begin
            state <= FPD_SEARCH;
            issue_index <= '0;
            issue_count <= INDEX_W'(((TAP_W + 1)'(search_start[SLOT_W-1:0])
                + (TAP_W + 1)'(sb_window)) >> SLOT_W) + 1'b1;
            issue_addr <= search_start[TAP_W-1:SLOT_W];
            offset <= search_start[SLOT_W-1:0];
            window_last <= sb_window;
          end
          FPD_SEARCH: begin
            if (pass_drained) begin
              state <= FPD_VALUE_SETUP;
            end
          end
          FPD_VALUE_SETUP: begin
            state <= FPD_VALUE;
            issue_index <= '0;
            issue_count <= INDEX_W'(((TAP_W + 1)'(around_start[SLOT_W-1:0])
                + (TAP_W + 1)'(FIR_WINDOW - 1)) >> SLOT_W) + 1'b1;
            issue_addr <= around_start[TAP_W-1:SLOT_W];
            offset <= around_start[SLOT_W-1:0];
            window_last <= TAP_W'(FIR_WINDOW - 1);
          end
          FPD_VALUE: begin
            if (pass_drained) begin
              state        <= FPD_INTERP;
              interp_count <= '0;
            end
          end
          FPD_INTERP: begin
            interp_count <= interp_count + 1'b1;
            if (interp_count == WAIT_W'(INTERP_WAIT - 1)) begin
              state <= FPD_OFFSET;
            end
          end
          FPD_OFFSET: begin
            if (bank == BANK_PREAMBLE) begin
              state      <= FPD_CHAN;
              chan_index <= '0;
              unit_valid <= 1'b1;
            end else begin
              state     <= FPD_DONE;
              sts_valid <= 1'b1;
            end
          end
          FPD_CHAN: begin
            if (chan_issue) begin
              chan_index <= chan_index + 1'b1;
            end
            if (chan_done) begin
              state <= FPD_STS_WAIT;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // word reductions
  itc_fpd_word #(
      .SUM_W(SUM_W)
  ) u_word (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (rx_flush),
      .valid_m0      (cir_fpd_rd.valid && tag_valid[CIR_RD_LATENCY] && state != FPD_VALUE),
      .data_m0       (cir_fpd_rd.data),
      .addr_m0       (tag_addr[CIR_RD_LATENCY]),
      .index_m0      (tag_index[CIR_RD_LATENCY]),
      .offset        (offset),
      .window_last   (window_last),
      .near_first    (near_first),
      .threshold     (threshold),
      .threshold_near(threshold_near),
      .valid_m4      (word_valid),
      .addr_m4       (word_addr),
      .max_mag_m4    (word_max_mag),
      .max_slot_m4   (word_max_slot),
      .sum_m4        (word_sum),
      .above_m4      (word_above),
      .above_slot_m4 (word_above_slot)
  );

  assign half_mag  = (word_max_mag[1] > word_max_mag[0]) ? word_max_mag[1] : word_max_mag[0];
  assign half_slot = (word_max_mag[1] > word_max_mag[0]) ? word_max_slot[1] : word_max_slot[0];

  // pass results
  always_ff @(posedge clk) begin
    if (state inside {FPD_WAIT, FPD_CHAN, FPD_STS_WAIT}) begin
      peak_mag  <= '0;
      peak_tap  <= '0;
      noise_sum <= '0;
    end
    if (word_valid && state == FPD_PEAK && (half_mag > peak_mag || word_addr == '0)) begin
      peak_mag <= half_mag;
      peak_tap <= {word_addr, half_slot};
    end
    if (word_valid && state == FPD_NOISE) begin
      noise_sum <= noise_sum + NOISE_W'(word_sum[0] + word_sum[1]);
    end
    if (state == FPD_THRESHOLD) begin
      sb_tap <= peak_tap;
    end
    if (word_valid && state == FPD_SEARCH && word_above && !found) begin
      sb_tap <= {word_addr, word_above_slot};
    end
  end

  // first tap above the threshold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found <= 1'b0;
    end else if (state inside {FPD_WAIT, FPD_THRESHOLD, FPD_CHAN, FPD_STS_WAIT}) begin
      found <= 1'b0;
    end else if (word_valid && state == FPD_SEARCH && word_above) begin
      found <= 1'b1;
    end
  end

  // sequence peak fraction over two stages, which the configuration allows because it holds through a receive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_chips <= '0;
      peak_factor    <= '0;
    end else begin
      sequence_chips <= STS_CHIPS_W'(ctl_rx_cfg.sts.blocks) * STS_CHIPS_W'(ctl_rx_cfg.code.len);
      peak_factor    <= bank == BANK_SEQUENCE && sequence_floor > ctl_rx_cfg.fpd.peak_frac
                        ? sequence_floor : ctl_rx_cfg.fpd.peak_frac;
    end
  end

  assign sequence_floor = sts_fraction_floor(sequence_chips);

  // threshold, one multiplier for the two peak parts and then the noise part
  always_comb begin
    scale_value  = peak_mag;
    scale_factor = peak_factor;
    if (state == FPD_THRESHOLD) begin
      scale_value  = noise;
      scale_factor = ctl_rx_cfg.fpd.noise_mult;
    end else if (state == FPD_NOISE) begin
      scale_factor = ctl_rx_cfg.fpd.peak_frac;
    end
  end

  assign scaled = scale_value * scale_factor;
  assign noise_scaled = scaled >> 4;

  always_ff @(posedge clk) begin
    if (state == FPD_NOISE_SETUP) begin
      peak_part <= MAG_W'(scaled >> 8);
    end
    if (state == FPD_NOISE) begin
      near_part <= MAG_W'(scaled >> 8);
    end
    if (state == FPD_NOISE && pass_drained) begin
      noise <= MAG_W'(noise_sum >> noise_shift);
    end
    if (state == FPD_THRESHOLD) begin
      if (noise_scaled > (MAG_W + 8)'(MAG_MAX)) begin
        threshold      <= MAG_MAX;
        threshold_near <= MAG_MAX;
      end else begin
        threshold <= noise_scaled > (MAG_W + 8)'(peak_part) ? MAG_W'(noise_scaled) : peak_part;
        threshold_near <= noise_scaled > (MAG_W + 8)'(near_part) ? MAG_W'(noise_scaled) : near_part;
      end
      near_first <= sb_window > TAP_W'(NEAR_TAPS) ? sb_window - TAP_W'(NEAR_TAPS) : '0;
    end
  end

  // eleven taps from four before the searchback tap
  always_ff @(posedge clk) begin
    if (cir_fpd_rd.valid && tag_valid[CIR_RD_LATENCY] && state == FPD_VALUE) begin
      for (int k = 0; k < CIR_TAPS_PER_WORD; k++) begin
        int position;
        position = CIR_TAPS_PER_WORD * int'(tag_index[CIR_RD_LATENCY]) + k - int'(offset);
        if (position >= 0 && position < FIR_WINDOW) begin
          around[position] <= cir_fpd_rd.data[k];
        end
      end
    end
  end

  // upsampling and peak interpolation
  assign interp_start = state == FPD_INTERP && interp_count == '0;

  itc_fpd_interp u_interp (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(rx_flush),
      .start(interp_start),
      .taps (around),
      .done (interp_done),
      .carry(interp_carry),
      .frac (interp_frac)
  );

  // refined first path tap
  always_ff @(posedge clk) begin
    if (interp_done) begin
      logic signed [TAP_W+1:0] moved;
      moved = $signed((TAP_W + 2)'(sb_tap)) + (TAP_W + 2)'(interp_carry);
      if (moved < 0) begin
        fp_tap <= TAP_W'(moved + $signed((TAP_W + 2)'(taps)));
      end else if (moved >= $signed((TAP_W + 2)'(taps))) begin
        fp_tap <= TAP_W'(moved - $signed((TAP_W + 2)'(taps)));
      end else begin
        fp_tap <= TAP_W'(moved);
      end
      fp_frac <= interp_frac;
      fp_base <= FIR_CARRY_W'(interp_carry + FIR_CARRY_W'(3));
    end
  end

  // offset of the peak from p within half a symbol, and the searchback tap from the peak, which
  // lies at most N/2 - 1 taps ahead of it
  always_comb begin
    peak_distance = $signed(DIST_W'(peak_tap)) - $signed(DIST_W'(peak_tap_cfg));
    if (peak_distance >= $signed(DIST_W'(taps_half))) begin
      peak_distance = peak_distance - $signed(DIST_W'(taps));
    end else if (peak_distance < -$signed(DIST_W'(taps_half))) begin
      peak_distance = peak_distance + $signed(DIST_W'(taps));
    end
    search_distance = $signed(DIST_W'(sb_tap)) - $signed(DIST_W'(peak_tap));
    if (sb_tap > peak_tap) begin
      search_distance = search_distance - $signed(DIST_W'(taps));
    end
  end

  always_ff @(posedge clk) begin
    if (state == FPD_NOISE_SETUP) begin
      peak_offset <= peak_distance;
    end
    if (state == FPD_VALUE_SETUP) begin
      search_offset <= peak_offset + search_distance;
    end
    if (interp_done) begin
      fp_offset <= OFFSET_W'(search_offset + DIST_W'(interp_carry));
    end
  end

  always_comb begin
    result_next           = '0;
    result_next.peak_tap  = peak_tap;
    result_next.peak_mag  = peak_mag;
    result_next.noise     = noise;
    result_next.threshold = threshold;
    result_next.fp_tap    = fp_tap;
    result_next.fp_offset = fp_offset;
    result_next.fp_frac   = fp_frac;
    for (int k = 0; k < 3; k++) begin
      result_next.fp_val[k] = around[32'(fp_base)+k];
    end
  end

  // results hold until the next result on the same output, because the sequence check reads the
  // preamble one later
  always_ff @(posedge clk) begin
    if (state == FPD_OFFSET && bank == BANK_PREAMBLE) begin
      unit_result <= result_next;
    end
    if (state == FPD_OFFSET && bank == BANK_SEQUENCE) begin
      sts_result <= result_next;
    end
  end

  always_comb begin
    fpd_unit_result       = unit_result;
    fpd_unit_result.valid = unit_valid;
    fpd_sts_result        = sts_result;
    fpd_sts_result.valid  = sts_valid;
  end

  // channel window from one tap before the first path
  always_ff @(posedge clk) begin
    if (state == FPD_OFFSET) begin
      chan_tap <= (fp_tap == '0) ? taps - 1'b1 : fp_tap - 1'b1;
    end else if (chan_issue) begin
      chan_tap <= (chan_tap == taps - 1'b1) ? '0 : chan_tap + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_valid <= 1'b0;
      chan_last  <= 1'b0;
    end else begin
      chan_valid <= cir_fpd_rd.valid && chan_tag_valid[CIR_RD_LATENCY] && !rx_flush;
      chan_last  <= cir_fpd_rd.valid && chan_tag_valid[CIR_RD_LATENCY] && !rx_flush
          && chan_tag_last[CIR_RD_LATENCY];
    end
  end

  always_ff @(posedge clk) begin
    if (cir_fpd_rd.valid && chan_tag_valid[CIR_RD_LATENCY]) begin
      chan_val <= cir_fpd_rd.data[chan_tag_slot[CIR_RD_LATENCY]];
    end
  end

  always_comb begin
    fpd_dem_chan       = '0;
    fpd_dem_chan.valid = chan_valid;
    fpd_dem_chan.last  = chan_last;
    fpd_dem_chan.val   = chan_val;
  end

endmodule
