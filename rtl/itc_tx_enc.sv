module itc_tx_enc
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   start,
    input logic                   abort,
    input logic [PAY_BYTES_W-1:0] bytes,

    output tx_buf_req_t tx_ctl_buf,
    input  tx_buf_rsp_t ctl_tx_buf,

    input  logic consume,
    output logic symbol_valid,
    output logic symbol_half,
    output logic symbol_negate,
    output logic symbol_last
);

  localparam int unsigned BITS_W = PAY_BYTES_W + 4;
  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned TAIL_BITS = 6;
  localparam logic [CRC_BITS-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_BITS-1:0] CRC_INIT = 32'hFFFF_FFFF;

  logic                   running;
  logic [     BITS_W-1:0] bit_index;
  logic [     BITS_W-1:0] data_bits;
  logic [     BITS_W-1:0] crc_end;
  logic [     BITS_W-1:0] total_bits;
  logic                   in_data;
  logic                   in_crc;
  logic                   byte_start;
  logic                   last_bit;

  logic [            7:0] data_byte;
  logic [            7:0] next_byte;
  logic                   next_valid;
  logic [PAY_BYTES_W-1:0] read_index;
  logic                   read_issue;
  logic                   read_due;
  logic                   read_req;
  logic [PAY_BYTES_W-1:0] read_req_index;

  logic [   CRC_BITS-1:0] crc;
  logic [  TAIL_BITS-1:0] history;
  logic                   bit_ready;
  logic                   produce;
  logic                   input_bit;
  logic [            7:0] byte_source;

  assign data_bits   = BITS_W'(bytes) << 3;
  assign crc_end     = data_bits + BITS_W'(CRC_BITS);
  assign total_bits  = crc_end + BITS_W'(TAIL_BITS);
  assign in_data     = bit_index < data_bits;
  assign in_crc      = !in_data && bit_index < crc_end;
  assign byte_start  = in_data && bit_index[2:0] == 3'd0;
  assign last_bit    = bit_index == total_bits - BITS_W'(1);

  assign bit_ready   = !byte_start || next_valid;
  assign produce     = running && bit_index < total_bits && (!symbol_valid || consume) && bit_ready;

  // input bit, bytes least significant bit first
  assign byte_source = byte_start ? next_byte : data_byte;

  always_comb begin
    if (in_data) begin
      input_bit = byte_source[0];
    end else if (in_crc) begin
      input_bit = !crc[0];
    end else begin
      input_bit = 1'b0;
    end
  end

  // the encoder stops after the last tail bit, because a frame without payload does not restart it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      bit_index <= '0;
    end else if (abort) begin
      running <= 1'b0;
    end else if (start) begin
      running   <= 1'b1;
      bit_index <= '0;
    end else if (produce) begin
      running   <= !last_bit;
      bit_index <= bit_index + BITS_W'(1);
    end
  end

  // byte reads, one byte held ahead of the encoder
  assign read_issue = (start && bytes != '0)
                   || (produce && byte_start && BITS_W'(read_index) < BITS_W'(bytes));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_req   <= 1'b0;
      read_due   <= 1'b0;
      next_valid <= 1'b0;
    end else if (abort || start) begin
      read_req   <= read_issue && !abort;
      read_due   <= 1'b0;
      next_valid <= 1'b0;
    end else begin
      read_req <= read_issue;
      read_due <= read_req;
      if (read_due && ctl_tx_buf.valid) begin
        next_valid <= 1'b1;
      end else if (produce && byte_start) begin
        next_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      read_index <= PAY_BYTES_W'(1);
    end else if (read_issue) begin
      read_index <= read_index + PAY_BYTES_W'(1);
    end
    if (read_issue) begin
      read_req_index <= start ? '0 : read_index;
    end
    if (read_due && ctl_tx_buf.valid) begin
      next_byte <= ctl_tx_buf.data;
    end
  end

  assign tx_ctl_buf.req   = read_req;
  assign tx_ctl_buf.index = read_req_index;

  // crc and convolutional encoder
  always_ff @(posedge clk) begin
    if (start) begin
      crc     <= CRC_INIT;
      history <= '0;
    end else if (produce) begin
      if (in_data) begin
        crc <= (crc >> 1) ^ ((crc[0] ^ input_bit) ? CRC_POLY : '0);
        data_byte <= byte_source >> 1;
      end else if (in_crc) begin
        crc <= crc >> 1;
      end
      history <= {history[TAIL_BITS-2:0], input_bit};
    end
  end

  // history[d - 1] is the input d bits back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_valid <= 1'b0;
    end else if (abort || start) begin
      symbol_valid <= 1'b0;
    end else if (produce) begin
      symbol_valid <= 1'b1;
    end else if (consume) begin
      symbol_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (produce) begin
      symbol_half   <= input_bit ^ history[1] ^ history[2] ^ history[4] ^ history[5];
      symbol_negate <= input_bit ^ history[0] ^ history[1] ^ history[2] ^ history[5];
      symbol_last   <= last_bit;
    end
  end

endmodule
