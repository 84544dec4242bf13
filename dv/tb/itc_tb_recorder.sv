module itc_tb_recorder #(
  parameter string NAME       = "record",
  parameter int    INDEX      = 0,
  parameter int    DATA_WIDTH = 12,
  parameter int    DEPTH_LOG2 = 16,
  parameter int    TIME_WIDTH = 40
) (
  input logic                  clk,
  input logic [TIME_WIDTH-1:0] tb_time,
  input logic                  record,
  input logic [DATA_WIDTH-1:0] data
);

  localparam int ENTRY_WIDTH = TIME_WIDTH + DATA_WIDTH;

  // written from cocotb
  /* verilator lint_off UNDRIVEN */
  logic clear_request;
  logic dump_request;
  /* verilator lint_on UNDRIVEN */

  logic [ENTRY_WIDTH-1:0] memory[2**DEPTH_LOG2];
  logic                   clear_acknowledge;
  logic                   dump_acknowledge;
  logic [DEPTH_LOG2:0]    count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  string                  file_name;

  initial begin
    file_name         = $sformatf("antenna%0d_%s.hex", INDEX, NAME);
    clear_acknowledge = 1'b0;
    dump_acknowledge  = 1'b0;
    count             = '0;
    overflow          = 1'b0;
  end

  // entries hold {tb_time, data}, oldest first
  always @(posedge clk) begin
    if (clear_request != clear_acknowledge) begin
      clear_acknowledge <= clear_request;
      count             <= '0;
      overflow          <= 1'b0;
    end else if (record) begin
      if (count[DEPTH_LOG2]) begin
        overflow <= 1'b1;
      end else begin
        memory[count[DEPTH_LOG2-1:0]] <= {tb_time, data};
        count                         <= count + 1'b1;
      end
    end

    if (dump_request != dump_acknowledge) begin
      dump_acknowledge <= dump_request;
      if (count != '0) begin
        $writememh(file_name, memory, 0, 32'(count) - 1);
      end
    end
  end

endmodule
