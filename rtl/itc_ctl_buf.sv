module itc_ctl_buf
  import itc_pkg::*;
  import itc_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                         reg_buf_write,
    input  logic [$clog2(BUF_WORDS)-1:0] reg_buf_index,
    input  logic [           WORD_W-1:0] reg_wdata,
    input  logic [           WORD_W-1:0] reg_wmask,
    output logic [           WORD_W-1:0] buf_reg_tx_rdata,
    output logic [           WORD_W-1:0] buf_reg_rx_rdata,

    input  tx_buf_req_t tx_ctl_buf,
    output tx_buf_rsp_t ctl_tx_buf,

    input logic      seq_buf_rx_write,
    input logic      seq_buf_rx_clear,
    // valid is qualified by the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input dem_byte_t dem_ctl_byte
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [BUF_BYTES-1:0][7:0] tx_bytes_q;
  logic [BUF_BYTES-1:0][7:0] rx_bytes_q;

  // transmit payload
  for (genvar b = 0; b < BUF_BYTES; b++) begin : g_tx_byte
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_bytes_q[b] <= '0;
      end else if (reg_buf_write && 32'(reg_buf_index) == b / BYTES_PER_WORD
                   && reg_wmask[8*(b%BYTES_PER_WORD)]) begin
        tx_bytes_q[b] <= reg_wdata[8*(b%BYTES_PER_WORD)+:8];
      end
    end
  end

  // received payload
  for (genvar b = 0; b < BUF_BYTES; b++) begin : g_rx_byte
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rx_bytes_q[b] <= '0;
      end else if (seq_buf_rx_write && 32'(dem_ctl_byte.index) == b) begin
        rx_bytes_q[b] <= dem_ctl_byte.data;
      end else if (seq_buf_rx_clear) begin
        rx_bytes_q[b] <= '0;
      end
    end
  end

  assign buf_reg_tx_rdata = tx_bytes_q[BYTES_PER_WORD*reg_buf_index+:BYTES_PER_WORD];
  assign buf_reg_rx_rdata = rx_bytes_q[BYTES_PER_WORD*reg_buf_index+:BYTES_PER_WORD];

  // transmitter read port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_tx_buf <= '0;
    end else if (tx_ctl_buf.req || ctl_tx_buf.valid) begin
      ctl_tx_buf.valid <= tx_ctl_buf.req;
      ctl_tx_buf.data  <= tx_bytes_q[tx_ctl_buf.index];
    end
  end

endmodule
