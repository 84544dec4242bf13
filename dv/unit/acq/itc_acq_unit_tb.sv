module itc_acq_unit_tb
  import itc_pkg::*;
#(
    parameter int DEPTH_LOG2 = 14,
    parameter int TL_LATENCY = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                load_request,
    input logic                go_request,
    input logic                dump_request,
    input logic [DEPTH_LOG2:0] length,
    input logic [DEPTH_LOG2:0] abort_at,
    input tb_t                 tag_start,

    input logic [  CODE_LEN_W-1:0] code_len,
    input logic [CODE_LEN_MAX-1:0] code_pos,
    input logic [CODE_LEN_MAX-1:0] code_neg,
    input logic [             7:0] kappa,
    input logic [             3:0] rho_shift,
    input logic [             7:0] lambda_cfg,
    input logic [             7:0] warmup,
    input logic [             3:0] dwell,
    input logic                    window_enable,
    input logic [    LED_TS_W-1:0] window_ns,
    input logic                    phase_valid,
    input tb_t                     phase_time,
    input logic [    LED_TS_W-1:0] period_ns,
    input tap_t                    peak_tap,
    input logic [STS_BLOCKS_W-1:0] sts_blocks,
    input logic [    DEPTH_LOG2:0] match_at
);

  typedef struct packed {
    logic                  valid;
    logic                  hold;
    logic                  framed;
    logic                  seeded;
    trk_lane_t [LANES-1:0] lane;
  } play_word_t;

  typedef logic signed [TL_W+1:0] wide_t;

  play_word_t                    memory           [2**DEPTH_LOG2];
  logic                          load_acknowledge;
  logic                          go_acknowledge;
  logic                          dump_acknowledge;
  logic                          playing;
  logic           [DEPTH_LOG2:0] address;
  logic           [        31:0] cycle;
  tb_t                           tag;
  int                            out_file;

  rx_cfg_t                       ctl_rx_cfg;
  cmd_t                          ctl_rx_cmd;
  trk_stream_t                   trk_acq_stream;
  cir_tl_stream_t                cir_acq_tl;
  led_phase_t                    led_acq_phase;
  acq_stream_t                   acq_unit_stream;
  acq_detect_t                   acq_trk_detect;
  logic                          sfd_acq_match;
  sts_code_t                     sts_acq_code;
  logic                          acq_sts_take;
  logic           [CODE_LEN_MAX-1:0] block_codes  [STS_BLOCKS_MAX];
  logic           [STS_BLOCKS_W-1:0] sts_block;

  logic signed    [    TL_W-1:0] ef_mem           [     CIR_TAPS];
  logic           [    TL_W-1:0] ea_mem           [     CIR_TAPS];
  cir_tl_stream_t                tl_pipe          [   TL_LATENCY];

  initial begin
    load_acknowledge = 1'b0;
    go_acknowledge   = 1'b0;
    dump_acknowledge = 1'b0;
    playing          = 1'b0;
    address          = '0;
    cycle            = '0;
    tag              = '0;
    out_file         = 0;
    ctl_rx_cmd       = '0;
    sts_block        = '0;
    for (int n = 0; n < TL_LATENCY; n++) tl_pipe[n] = '0;
  end

  // configuration under test
  always_comb begin
    ctl_rx_cfg                   = '0;
    ctl_rx_cfg.code.len          = code_len;
    ctl_rx_cfg.code.pos          = code_pos;
    ctl_rx_cfg.code.neg          = code_neg;
    ctl_rx_cfg.acq.kappa         = kappa;
    ctl_rx_cfg.acq.rho_shift     = rho_shift;
    ctl_rx_cfg.acq.lambda        = lambda_cfg;
    ctl_rx_cfg.acq.warmup        = warmup;
    ctl_rx_cfg.acq.dwell         = dwell;
    ctl_rx_cfg.acq.window_enable = window_enable;
    ctl_rx_cfg.acq.window_ns     = window_ns;
    ctl_rx_cfg.cir.peak_tap      = peak_tap;
    ctl_rx_cfg.sts.blocks        = sts_blocks;
    led_acq_phase.valid          = phase_valid;
    led_acq_phase.phase_time     = phase_time;
    led_acq_phase.period_ns      = period_ns;
  end

  // stream player: word 0 is presented in the start cycle, and every run ends with abort
  always @(posedge clk) begin
    ctl_rx_cmd.start <= 1'b0;
    ctl_rx_cmd.abort <= 1'b0;
    if (load_request != load_acknowledge) begin
      load_acknowledge <= load_request;
      $readmemh("acq_in.hex", memory);
      $readmemh("acq_codes.hex", block_codes);
      if (out_file != 0) $fclose(out_file);
      out_file = $fopen("acq_out.txt", "w");
    end
    if (go_request != go_acknowledge) begin
      go_acknowledge   <= go_request;
      ctl_rx_cmd.start <= 1'b1;
      playing          <= 1'b1;
      address          <= '0;
      cycle            <= '0;
      tag              <= tag_start;
    end else if (playing) begin
      address <= address + 1'b1;
      cycle   <= cycle + 1'b1;
      tag     <= tag + tb_t'(TB_STEP);
      if (address + 1'b1 == abort_at) ctl_rx_cmd.abort <= 1'b1;
    end
    if (dump_request != dump_acknowledge) begin
      dump_acknowledge <= dump_request;
      playing          <= 1'b0;
      ctl_rx_cmd.abort <= 1'b1;
      if (out_file != 0) $fclose(out_file);
      out_file = 0;
    end
  end

  always_comb begin
    play_word_t word;
    word = memory[address[DEPTH_LOG2-1:0]];
    trk_acq_stream = '0;
    if (playing && address < length) begin
      trk_acq_stream.valid  = word.valid;
      trk_acq_stream.hold   = word.hold;
      trk_acq_stream.framed = word.framed;
      trk_acq_stream.seeded = word.seeded;
      trk_acq_stream.lane   = word.lane;
    end
    trk_acq_stream.tag = tag;
  end

  // trigg-leach stand-in for the cir engine, state cleared by start
  always @(posedge clk) begin
    cir_tl_stream_t record;
    record = '0;
    if (ctl_rx_cmd.start) begin
      for (int t = 0; t < CIR_TAPS; t++) begin
        ef_mem[t] = '0;
        ea_mem[t] = '0;
      end
    end else if (acq_unit_stream.valid && !acq_unit_stream.framed) begin
      record.valid = 1'b1;
      record.tag   = acq_unit_stream.tag;
      record.sym   = acq_unit_stream.sym;
      for (int k = 0; k < LANES; k++) begin
        wide_t eps;
        wide_t magnitude;
        wide_t ef;
        wide_t ea;
        tap_t  tap;
        tap                = acq_unit_stream.lane[k].tap;
        eps                = wide_t'(acq_unit_stream.lane[k].eps);
        magnitude          = eps < 0 ? -eps : eps;
        ef                 = wide_t'(ef_mem[tap]);
        ea                 = wide_t'({1'b0, ea_mem[tap]});
        ef                 = ef + ((eps - ef) >>> rho_shift);
        ea                 = ea + ((magnitude - ea) >>> rho_shift);
        ef_mem[tap]        = TL_W'(ef);
        ea_mem[tap]        = TL_W'(ea);
        record.lane[k].tap = tap;
        record.lane[k].ef  = TL_W'(ef);
        record.lane[k].ea  = TL_W'(ea);
      end
    end
    tl_pipe[0] <= record;
    for (int n = 1; n < TL_LATENCY; n++) tl_pipe[n] <= tl_pipe[n-1];
  end

  assign cir_acq_tl = tl_pipe[TL_LATENCY-1];

  // start-of-frame match and a sequence stand-in that presents the next block after every take
  assign sfd_acq_match = playing && match_at != '0 && cycle == 32'(match_at);

  always @(posedge clk) begin
    if (ctl_rx_cmd.start) begin
      sts_block <= '0;
    end else if (acq_sts_take) begin
      sts_block <= sts_block + 1'b1;
    end
  end

  always_comb begin
    sts_acq_code.valid = playing && sts_block < sts_blocks;
    sts_acq_code.block = sts_block;
    sts_acq_code.neg   = block_codes[sts_block[STS_BLOCKS_W-2:0]];
  end

  // recorder: output lags and detections, stamped with the cycle since start
  always @(posedge clk) begin
    if (out_file != 0 && playing) begin
      if (acq_unit_stream.valid) begin
        $fwrite(out_file, "S %0d %0d %0d %0d %0d %0d", cycle, acq_unit_stream.hold,
                acq_unit_stream.framed, acq_unit_stream.seeded, acq_unit_stream.tag,
                acq_unit_stream.sym);
        for (int k = 0; k < LANES; k++) begin
          logic signed [CORR_W-1:0] y_i;
          logic signed [CORR_W-1:0] y_q;
          logic signed [  TL_W-1:0] eps;
          y_i = acq_unit_stream.lane[k].y.i;
          y_q = acq_unit_stream.lane[k].y.q;
          eps = acq_unit_stream.lane[k].eps;
          $fwrite(out_file, " %0d %0d %0d %0d %0d %0d", acq_unit_stream.lane[k].use_lag,
                  acq_unit_stream.lane[k].sym_start, acq_unit_stream.lane[k].tap, int'(y_i),
                  int'(y_q), int'(eps));
        end
        $fwrite(out_file, "\n");
      end
      if (acq_trk_detect.valid) begin
        $fwrite(out_file, "D %0d %0d\n", cycle, acq_trk_detect.peak_time);
      end
      if (acq_unit_stream.valid && (acq_unit_stream.lane[0].sts || acq_unit_stream.lane[1].sts
                                    || acq_unit_stream.lane[2].sts)) begin
        $fwrite(out_file, "Q %0d", cycle);
        for (int k = 0; k < LANES; k++) begin
          $fwrite(out_file, " %0d %0d", acq_unit_stream.lane[k].sts, acq_unit_stream.lane[k].sts_first);
        end
        $fwrite(out_file, "\n");
      end
      if (acq_sts_take) begin
        $fwrite(out_file, "T %0d %0d\n", cycle, sts_acq_code.block);
      end
    end
  end

  itc_acq u_acq (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rx_cfg     (ctl_rx_cfg),
      .ctl_rx_cmd     (ctl_rx_cmd),
      .trk_acq_stream (trk_acq_stream),
      .cir_acq_tl     (cir_acq_tl),
      .led_acq_phase  (led_acq_phase),
      .sfd_acq_match  (sfd_acq_match),
      .sts_acq_code   (sts_acq_code),
      .acq_sts_take   (acq_sts_take),
      .acq_unit_stream(acq_unit_stream),
      .acq_trk_detect (acq_trk_detect)
  );

endmodule
