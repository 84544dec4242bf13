module itc_acq_corr
  import itc_pkg::*;
#(
    parameter int unsigned SPAN_W = 10
) (
    input  logic                                           clk,
    input  logic                                           gclk,
    input  logic                                           rst_n,
    input  logic                                           take,
    input  logic                                           pipe_en,
    input  logic                                           start,
    input  logic                                           flush,
    input  logic        [           1:0]                   align,
    input  logic        [    SPAN_W-1:0]                   span_len,
    input  logic        [CODE_LEN_W-1:0]                   flag_slot,
    input  tb_t                                            tag_offset,
    input  trk_stream_t                                    trk_acq_stream,
    input  logic        [     LANES-1:0][CODE_LEN_MAX-1:0] coef_plus,
    input  logic        [     LANES-1:0][CODE_LEN_MAX-1:0] coef_minus,
    input  logic        [     LANES-1:0][  CODE_LEN_W-1:0] n_minus,
    input  logic        [     LANES-1:0]                   sts_e0,
    input  logic        [     LANES-1:0]                   sts_first_e0,
    output logic        [     LANES-1:0]                   use_lag_e1,
    output logic        [     LANES-1:0]                   sym_start_e1,
    output logic        [     LANES-1:0]                   skip_s3,
    output acq_stream_t                                    corr_s3
);

  corr_smp_t   [LANES-1:0][CODE_LEN_MAX-1:0] tap_smp;
  acq_stream_t                               line_s3;
  corr_t       [LANES-1:0]                   y_s3;

  // realignment, delay line and flags
  itc_acq_line #(
      .SPAN_W(SPAN_W)
  ) u_line (
      .clk           (clk),
      .gclk          (gclk),
      .rst_n         (rst_n),
      .take          (take),
      .pipe_en       (pipe_en),
      .start         (start),
      .flush         (flush),
      .align         (align),
      .span_len      (span_len),
      .flag_slot     (flag_slot),
      .tag_offset    (tag_offset),
      .trk_acq_stream(trk_acq_stream),
      .sts_e0        (sts_e0),
      .sts_first_e0  (sts_first_e0),
      .use_lag_e1    (use_lag_e1),
      .sym_start_e1  (sym_start_e1),
      .skip_s3       (skip_s3),
      .tap_smp       (tap_smp),
      .line_s3       (line_s3)
  );

  // adder trees, one per lag
  for (genvar j = 0; j < LANES; j++) begin : g_tree
    itc_acq_tree u_tree (
        .gclk      (gclk),
        .coef_plus (coef_plus[j]),
        .coef_minus(coef_minus[j]),
        .n_minus   (n_minus[j]),
        .tap_smp   (tap_smp[j]),
        .y_s3      (y_s3[j])
    );
  end

  always_comb begin
    corr_s3 = line_s3;
    for (int j = 0; j < LANES; j++) begin
      corr_s3.lane[j].y = y_s3[j];
    end
  end

endmodule
