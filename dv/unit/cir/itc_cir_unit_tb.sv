module itc_cir_unit_tb
  import itc_pkg::*;
#(
    parameter int DEPTH_LOG2 = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                load_request,
    input logic                go_request,
    input logic                go_idle,
    input logic                stop_request,
    input logic                stop_live,
    input logic [DEPTH_LOG2:0] length,
    input tb_t                 tag_start,

    input logic [CODE_LEN_W-1:0] code_len,
    input logic [ ACC_SYM_W-1:0] acc_symbols,
    input logic [ ACC_SYM_W-1:0] lock_symbols,
    input logic [           3:0] rho_shift,
    input tap_t                  peak_tap,
    input logic [           7:0] noise_mult,
    input logic [           7:0] peak_frac,
    input tap_t                  sb_window,
    input logic [           3:0] noise_log2,

    input  cir_rd_req_t  tb_cir_rd,
    output cir_rd_rsp_t  cir_fpd_rd,
    input  cir_apb_req_t ctl_cir_rd,
    output cir_apb_rsp_t cir_ctl_rd,

    output logic               playing,
    output logic        [31:0] cycle,
    output cir_status_t        cir_unit_status,
    output logic               cir_rxin_lock
);

  typedef struct packed {
    logic valid;
    logic hold;
    logic framed;
    logic seeded;
    logic [LANES-1:0] sts;
    logic [LANES-1:0] sts_first;
    sym_t sym;
    logic [LANES-1:0] use_lag;
    logic [LANES-1:0] sym_start;
    logic [LANES-1:0][15:0] tap;
    logic [LANES-1:0][15:0] y_i;
    logic [LANES-1:0][15:0] y_q;
    logic [LANES-1:0][31:0] eps;
  } play_word_t;

  play_word_t                     memory           [2**DEPTH_LOG2];
  logic                           load_acknowledge;
  logic                           go_acknowledge;
  logic                           stop_acknowledge;
  logic           [ DEPTH_LOG2:0] address;
  tb_t                            tag;
  int                             out_file;
  logic                           lock_seen;
  logic           [ACC_SYM_W-1:0] count_seen;

  rx_cfg_t                        ctl_rx_cfg;
  cmd_t                           ctl_rx_cmd;
  acq_stream_t                    acq_cir_stream;
  cir_tl_stream_t                 cir_acq_tl;
  cir_rd_req_t                    fpd_cir_rd;
  cir_rd_req_t                    fpd_unit_rd;
  fpd_result_t                    fpd_unit_result;

  initial begin
    load_acknowledge = 1'b0;
    go_acknowledge   = 1'b0;
    stop_acknowledge = 1'b0;
    playing          = 1'b0;
    address          = '0;
    cycle            = '0;
    tag              = '0;
    out_file         = 0;
    lock_seen        = 1'b0;
    count_seen       = '0;
    ctl_rx_cmd       = '0;
  end

  always_comb begin
    ctl_rx_cfg                  = '0;
    ctl_rx_cfg.code.len         = code_len;
    ctl_rx_cfg.cir.acc_symbols  = acc_symbols;
    ctl_rx_cfg.cir.lock_symbols = lock_symbols;
    ctl_rx_cfg.acq.rho_shift    = rho_shift;
    ctl_rx_cfg.cir.peak_tap     = peak_tap;
    ctl_rx_cfg.fpd.noise_mult   = noise_mult;
    ctl_rx_cfg.fpd.peak_frac    = peak_frac;
    ctl_rx_cfg.fpd.sb_window    = sb_window;
    ctl_rx_cfg.fpd.noise_log2   = noise_log2;
  end

  // the bench reads the bank itself once first-path detection is done
  assign fpd_cir_rd = tb_cir_rd.req ? tb_cir_rd : fpd_unit_rd;

  // stream player: word 0 is presented in the cycle after start, cycle counts words.
  // go_idle plays the stream with no start, as an idle engine would meet it.
  // The record restarts with every play, so that a start without abort records
  // only what follows it.
  always @(posedge clk) begin
    ctl_rx_cmd.start <= 1'b0;
    ctl_rx_cmd.abort <= 1'b0;
    if (load_request != load_acknowledge) begin
      load_acknowledge <= load_request;
      $readmemh("cir_in.hex", memory);
    end
    if (load_request != load_acknowledge || go_request != go_acknowledge) begin
      if (out_file != 0) $fclose(out_file);
      out_file = $fopen("cir_out.txt", "w");
    end
    if (go_request != go_acknowledge) begin
      go_acknowledge   <= go_request;
      ctl_rx_cmd.start <= !go_idle;
      playing          <= 1'b1;
      address          <= '0;
      cycle            <= '0;
      tag              <= tag_start;
      lock_seen        <= 1'b0;
      count_seen       <= '0;
    end else if (playing && ctl_rx_cmd.start == 1'b0) begin
      address <= address + 1'b1;
      cycle   <= cycle + 1'b1;
      tag     <= tag + tb_t'(TB_STEP);
    end
    // stop_live aborts with the stream still playing and the record still open
    if (stop_request != stop_acknowledge) begin
      stop_acknowledge <= stop_request;
      ctl_rx_cmd.abort <= 1'b1;
      if (!stop_live) begin
        playing <= 1'b0;
        if (out_file != 0) $fclose(out_file);
        out_file = 0;
      end
    end
  end

  always_comb begin
    play_word_t word;
    word           = memory[address[DEPTH_LOG2-1:0]];
    acq_cir_stream = '0;
    if (playing && !ctl_rx_cmd.start && address < length) begin
      acq_cir_stream.valid  = word.valid;
      acq_cir_stream.hold   = word.hold;
      acq_cir_stream.framed = word.framed;
      acq_cir_stream.seeded = word.seeded;
      acq_cir_stream.sym    = word.sym;
      for (int k = 0; k < LANES; k++) begin
        acq_cir_stream.lane[k].use_lag   = word.use_lag[k];
        acq_cir_stream.lane[k].sts       = word.sts[k];
        acq_cir_stream.lane[k].sts_first = word.sts_first[k];
        acq_cir_stream.lane[k].sym_start = word.sym_start[k];
        acq_cir_stream.lane[k].tap       = word.tap[k][TAP_W-1:0];
        acq_cir_stream.lane[k].y.i       = word.y_i[k][CORR_W-1:0];
        acq_cir_stream.lane[k].y.q       = word.y_q[k][CORR_W-1:0];
        acq_cir_stream.lane[k].eps       = word.eps[k][TL_W-1:0];
      end
    end
    acq_cir_stream.tag = tag;
  end

  // recorder, stamped with the stream cycle of the current output. The edges that reopen the
  // record and the start cycle, whose outputs are still those of an earlier receive, are skipped.
  always @(posedge clk) begin
    if (out_file != 0 && playing && !ctl_rx_cmd.start && load_request == load_acknowledge
        && go_request == go_acknowledge) begin
      if (cir_acq_tl.valid) begin
        $fwrite(out_file, "T %0d %0d %0d", cycle, cir_acq_tl.tag, cir_acq_tl.sym);
        for (int k = 0; k < LANES; k++) begin
          logic signed [TL_W-1:0] ef;
          ef = cir_acq_tl.lane[k].ef;
          $fwrite(out_file, " %0d %0d %0d", cir_acq_tl.lane[k].tap, int'(ef),
                  cir_acq_tl.lane[k].ea);
        end
        $fwrite(out_file, "\n");
      end
      if (cir_rxin_lock && !lock_seen) begin
        lock_seen <= 1'b1;
        $fwrite(out_file, "L %0d\n", cycle);
      end
      if (cir_unit_status.acc_count != count_seen) begin
        count_seen <= cir_unit_status.acc_count;
        $fwrite(out_file, "C %0d %0d\n", cycle, cir_unit_status.acc_count);
      end
      if (fpd_unit_result.valid) begin
        $fwrite(out_file, "F %0d %0d %0d %0d %0d %0d %0d", cycle, fpd_unit_result.peak_tap,
                fpd_unit_result.peak_mag, fpd_unit_result.noise, fpd_unit_result.threshold,
                fpd_unit_result.fp_tap, int'(fpd_unit_result.fp_offset));
        for (int k = 0; k < 3; k++) begin
          logic signed [CIR_W-1:0] v_i;
          logic signed [CIR_W-1:0] v_q;
          v_i = fpd_unit_result.fp_val[k].i;
          v_q = fpd_unit_result.fp_val[k].q;
          $fwrite(out_file, " %0d %0d", int'(v_i), int'(v_q));
        end
        $fwrite(out_file, " %0d\n", int'(fpd_unit_result.fp_frac));
      end
      if (cir_unit_status.sts_done) begin
        $fwrite(out_file, "S %0d\n", cycle);
      end
      if (cir_unit_status.acc_done) begin
        $fwrite(out_file, "D %0d %0d %0d %0d\n", cycle, cir_unit_status.acc_count,
                cir_unit_status.last_sym, cir_unit_status.final_sym);
      end
    end
  end

  itc_fpd u_fpd (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rx_cfg     (ctl_rx_cfg),
      .ctl_rx_cmd     (ctl_rx_cmd),
      .cir_fpd_status (cir_unit_status),
      .fpd_cir_rd     (fpd_unit_rd),
      .cir_fpd_rd     (cir_fpd_rd),
      .fpd_unit_result(fpd_unit_result)
  );

  itc_cir u_cir (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_rx_cfg     (ctl_rx_cfg),
      .ctl_rx_cmd     (ctl_rx_cmd),
      .acq_cir_stream (acq_cir_stream),
      .cir_acq_tl     (cir_acq_tl),
      .cir_rxin_lock  (cir_rxin_lock),
      .cir_unit_status(cir_unit_status),
      .fpd_cir_rd     (fpd_cir_rd),
      .cir_fpd_rd     (cir_fpd_rd),
      .ctl_cir_rd     (ctl_cir_rd),
      .cir_ctl_rd     (cir_ctl_rd)
  );

endmodule
