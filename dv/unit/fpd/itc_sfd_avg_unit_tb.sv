module itc_sfd_avg_unit_tb
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic abort,

    input logic                    record_valid,
    input sym_t                    record_sym,
    input tb_t                     record_time,
    input logic signed [ MU_W-1:0] record_mu,
    input logic        [NCO_W-1:0] record_phase,
    input logic        [NCO_W-1:0] record_freq,

    input logic                 acc_done,
    input logic [ACC_SYM_W-1:0] acc_count,
    input sym_t                 last_sym,

    output logic                    avg_ready,
    output tb_t                     avg_base_time,
    output logic signed [ TB_W+7:0] avg_mean_x,
    output sym_t                    avg_first_sym,
    output sym_t                    avg_last_sym,
    output tb_t                     avg_centre_time,
    output logic        [NCO_W-1:0] avg_centre_phase,
    output logic        [NCO_W-1:0] avg_centre_freq,
    output logic                    avg_missing
);

  trk_sym_t    record;
  cir_status_t status;
  logic        running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (start || abort) begin
      running <= start && !abort;
    end
  end

  always_comb begin
    record            = '0;
    record.valid      = record_valid;
    record.sym        = record_sym;
    record.start_time = record_time;
    record.mu         = record_mu;
    record.nco_phase  = record_phase;
    record.nco_freq   = record_freq;
    status            = '0;
    status.acc_done   = acc_done;
    status.acc_count  = acc_count;
    status.last_sym   = last_sym;
  end

  itc_sfd_avg u_avg (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_start        (start && !abort),
      .rx_abort        (abort),
      .running         (running),
      .trk_sfd_sym     (record),
      .cir_sfd_status  (status),
      .avg_ready       (avg_ready),
      .avg_base_time   (avg_base_time),
      .avg_mean_x      (avg_mean_x),
      .avg_first_sym   (avg_first_sym),
      .avg_last_sym    (avg_last_sym),
      .avg_centre_time (avg_centre_time),
      .avg_centre_phase(avg_centre_phase),
      .avg_centre_freq (avg_centre_freq),
      .avg_missing     (avg_missing)
  );

endmodule
