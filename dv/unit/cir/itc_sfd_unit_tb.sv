module itc_sfd_unit_tb
  import itc_pkg::*;
#(
    parameter int DEPTH_LOG2 = 14
) (
    input logic clk,
    input logic rst_n,

    input logic                load_request,
    input logic                go_request,
    input logic                stop_request,
    input logic [DEPTH_LOG2:0] length,

    input logic [ CODE_LEN_W-1:0] code_len,
    input tap_t                   peak_tap,
    input tap_t                   sb_window,
    input sym_t                   final_ahead,
    input logic [  SFD_LEN_W-1:0] sfd_len,
    input logic [SFD_LEN_MAX-1:0] sfd_pos,
    input logic [SFD_LEN_MAX-1:0] sfd_neg,
    input logic [            4:0] match_min,
    input logic [           31:0] rate_ratio,

    output logic        playing,
    output logic [31:0] cycle
);

  typedef struct packed {
    logic valid;
    logic hold;
    logic framed;
    logic seeded;
    sym_t sym;
    logic [LANES-1:0] use_lag;
    logic [LANES-1:0] sym_start;
    logic [LANES-1:0][15:0] tap;
    logic [LANES-1:0][15:0] y_i;
    logic [LANES-1:0][15:0] y_q;
    logic record_valid;
    sym_t record_sym;
    logic [47:0] record_time;
    logic [15:0] record_mu;
    logic [31:0] record_rate;
    logic [31:0] record_phase;
    logic [31:0] record_freq;
    logic fp_valid;
    logic [15:0] fp_offset;
    logic [7:0] fp_frac;
    logic acc_done;
    logic [15:0] acc_count;
    sym_t last_sym;
    logic cmd_start;
    logic cmd_abort;
  } play_word_t;

  play_word_t                    memory           [2**DEPTH_LOG2];
  logic                          load_acknowledge;
  logic                          go_acknowledge;
  logic                          stop_acknowledge;
  logic                          go_start;
  logic                          stop_abort;
  logic                          live;
  logic          [ DEPTH_LOG2:0] address;
  int                            out_file;
  logic          [ACC_SYM_W-1:0] acc_count;
  sym_t                          last_sym;

  rx_cfg_t                       ctl_rx_cfg;
  cmd_t                          ctl_rx_cmd;
  acq_stream_t                   acq_sfd_stream;
  trk_sym_t                      trk_sfd_sym;
  fpd_result_t                   fpd_sfd_result;
  cir_status_t                   cir_sfd_status;
  sfd_decision_t                 sfd_trk_decision;
  logic                          sfd_ctl_match;
  sfd_result_t                   sfd_ctl_result;

  initial begin
    load_acknowledge = 1'b0;
    go_acknowledge   = 1'b0;
    stop_acknowledge = 1'b0;
    playing          = 1'b0;
    address          = '0;
    cycle            = '0;
    out_file         = 0;
    go_start         = 1'b0;
    stop_abort       = 1'b0;
    acc_count        = '0;
    last_sym         = '0;
  end

  always_comb begin
    ctl_rx_cfg                = '0;
    ctl_rx_cfg.code.len       = code_len;
    ctl_rx_cfg.cir.peak_tap   = peak_tap;
    ctl_rx_cfg.fpd.sb_window  = sb_window;
    ctl_rx_cfg.sfd.len        = sfd_len;
    ctl_rx_cfg.sfd.pos        = sfd_pos;
    ctl_rx_cfg.sfd.neg        = sfd_neg;
    ctl_rx_cfg.sfd.match_min  = match_min;
    ctl_rx_cfg.trk.rate_ratio = rate_ratio;
  end

  // player: word 0 is presented in the cycle after start
  always @(posedge clk) begin
    go_start   <= 1'b0;
    stop_abort <= 1'b0;
    if (load_request != load_acknowledge) begin
      load_acknowledge <= load_request;
      $readmemh("sfd_in.hex", memory);
      if (out_file != 0) $fclose(out_file);
      out_file = $fopen("sfd_out.txt", "w");
    end
    if (go_request != go_acknowledge) begin
      go_acknowledge <= go_request;
      go_start       <= 1'b1;
      playing        <= 1'b1;
      address        <= '0;
      cycle          <= '0;
      acc_count      <= '0;
      last_sym       <= '0;
    end else if (playing && !go_start) begin
      address <= address + 1'b1;
      cycle   <= cycle + 1'b1;
      if (address < length) begin
        acc_count <= cir_sfd_status.acc_count;
        last_sym  <= cir_sfd_status.last_sym;
      end
    end
    if (stop_request != stop_acknowledge) begin
      stop_acknowledge <= stop_request;
      playing          <= 1'b0;
      stop_abort       <= 1'b1;
      if (out_file != 0) $fclose(out_file);
      out_file = 0;
    end
  end

  // a word may also start or abort a receive in the cycle it is presented
  always_comb begin
    play_word_t word;
    word             = memory[address[DEPTH_LOG2-1:0]];
    live             = playing && !go_start && address < length;
    ctl_rx_cmd       = '0;
    ctl_rx_cmd.start = go_start || (live && word.cmd_start);
    ctl_rx_cmd.abort = stop_abort || (live && word.cmd_abort);
    acq_sfd_stream   = '0;
    trk_sfd_sym      = '0;
    fpd_sfd_result   = '0;
    cir_sfd_status   = '0;
    if (live) begin
      acq_sfd_stream.valid  = word.valid;
      acq_sfd_stream.hold   = word.hold;
      acq_sfd_stream.framed = word.framed;
      acq_sfd_stream.seeded = word.seeded;
      acq_sfd_stream.sym    = word.sym;
      for (int k = 0; k < LANES; k++) begin
        acq_sfd_stream.lane[k].use_lag   = word.use_lag[k];
        acq_sfd_stream.lane[k].sym_start = word.sym_start[k];
        acq_sfd_stream.lane[k].tap       = word.tap[k][TAP_W-1:0];
        acq_sfd_stream.lane[k].y.i       = word.y_i[k][CORR_W-1:0];
        acq_sfd_stream.lane[k].y.q       = word.y_q[k][CORR_W-1:0];
      end
      trk_sfd_sym.valid        = word.record_valid;
      trk_sfd_sym.sym          = word.record_sym;
      trk_sfd_sym.start_time   = word.record_time[TB_W-1:0];
      trk_sfd_sym.mu           = word.record_mu;
      trk_sfd_sym.rate         = word.record_rate;
      trk_sfd_sym.nco_phase    = word.record_phase;
      trk_sfd_sym.nco_freq     = word.record_freq;
      fpd_sfd_result.valid     = word.fp_valid;
      fpd_sfd_result.fp_offset = word.fp_offset[OFFSET_W-1:0];
      fpd_sfd_result.fp_frac   = word.fp_frac[FRAC_W-1:0];
      cir_sfd_status.acc_done  = word.acc_done;
    end

    // the accumulation count and last symbol stay as they were after the last word
    cir_sfd_status.acc_count = live ? word.acc_count[ACC_SYM_W-1:0] : acc_count;
    cir_sfd_status.last_sym  = live ? word.last_sym : last_sym;
    cir_sfd_status.final_sym = cir_sfd_status.last_sym + final_ahead;
  end

  // recorder
  always @(posedge clk) begin
    if (out_file != 0 && playing) begin
      if (sfd_trk_decision.valid) begin
        $fwrite(out_file, "S %0d %0d %0d\n", cycle, sfd_trk_decision.sym,
                sfd_trk_decision.decision);
      end
      if (sfd_ctl_match) begin
        $fwrite(out_file, "M %0d\n", cycle);
      end
      if (u_sfd.refuse_pulse) begin
        $fwrite(out_file, "N %0d\n", cycle);
      end
      if (sfd_ctl_result.valid) begin
        $fwrite(out_file, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle,
                sfd_ctl_result.cir_short, sfd_ctl_result.timestamp, sfd_ctl_result.marker_sym,
                sfd_ctl_result.marker.sym, sfd_ctl_result.marker.start_time,
                sfd_ctl_result.marker.mu, sfd_ctl_result.marker.rate,
                sfd_ctl_result.marker.nco_phase, sfd_ctl_result.marker.nco_freq,
                sfd_ctl_result.centre_time, sfd_ctl_result.centre_phase,
                sfd_ctl_result.centre_freq);
      end
    end
  end

  itc_sfd u_sfd (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_rx_cfg      (ctl_rx_cfg),
      .ctl_rx_cmd      (ctl_rx_cmd),
      .acq_sfd_stream  (acq_sfd_stream),
      .trk_sfd_sym     (trk_sfd_sym),
      .fpd_sfd_result  (fpd_sfd_result),
      .cir_sfd_status  (cir_sfd_status),
      .sfd_trk_decision(sfd_trk_decision),
      .sfd_ctl_match   (sfd_ctl_match),
      .sfd_ctl_result  (sfd_ctl_result)
  );

endmodule
