module itc_tb_de_player #(
  parameter int INDEX      = 0,
  parameter int DEPTH_LOG2 = 14,
  parameter int LANES      = 3
) (
  input  logic             clk,
  input  logic [LANES-1:0] led_int_minus,
  output logic             led_de
);

  // written from cocotb
  /* verilator lint_off UNDRIVEN */
  logic                play_request;
  logic [DEPTH_LOG2:0] length;
  /* verilator lint_on UNDRIVEN */

  logic                memory[2**DEPTH_LOG2];
  logic                play_acknowledge;
  logic                active;
  logic [DEPTH_LOG2:0] index;
  logic [31:0]         pair_count;
  logic                minus_active_previous;
  logic                de_advance;
  logic                next_bit;
  logic                held_bit;
  string               file_name;

  initial begin
    file_name             = $sformatf("antenna%0d_de.hex", INDEX);
    play_acknowledge      = 1'b0;
    active                = 1'b0;
    index                 = '0;
    pair_count            = '0;
    minus_active_previous = 1'b0;
    held_bit              = 1'b0;
  end

  // advance point: led_de takes a pair's bit at the clock edge that ends the
  // last cycle of its int_minus window and holds it until the next pair's
  assign de_advance = minus_active_previous && (led_int_minus == '0);
  assign next_bit   = active && memory[index[DEPTH_LOG2-1:0]];
  assign led_de     = de_advance ? next_bit : held_bit;

  always @(posedge clk) begin
    minus_active_previous <= led_int_minus != '0;

    if (play_request != play_acknowledge) begin
      play_acknowledge <= play_request;
      if (length != '0) begin
        $readmemh(file_name, memory);
      end
      active     <= length != '0;
      index      <= '0;
      pair_count <= '0;
      held_bit   <= 1'b0;
    end else if (de_advance) begin
      pair_count <= pair_count + 32'd1;
      held_bit   <= next_bit;
      if (active) begin
        index <= index + 1'b1;
        if (index == length - 1'b1) begin
          active <= 1'b0;
        end
      end
    end
  end

endmodule
