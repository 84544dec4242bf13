module itc_tb_de_player #(
  parameter int INDEX      = 0,
  parameter int DEPTH_LOG2 = 14,
  parameter int LANES      = 3
) (
  input  logic             clk,
  input  logic [LANES-1:0] led_int_minus,
  output logic             led_de
);

  // comparator models, named by the clock edge at which led_de takes a pair's bit
  localparam logic [1:0] CHANGE_LAST_MINUS = 2'd0;
  localparam logic [1:0] CHANGE_SEEN_END = 2'd1;
  localparam logic [1:0] CHANGE_FIRST_CLEAR = 2'd2;

  // written from cocotb
  /* verilator lint_off UNDRIVEN */
  logic                play_request;
  logic [DEPTH_LOG2:0] length;
  logic [7:0]          de_delay_ns;
  logic [1:0]          change_mode;
  /* verilator lint_on UNDRIVEN */

  logic                memory[2**DEPTH_LOG2];
  logic                play_acknowledge;
  logic                active;
  logic [DEPTH_LOG2:0] index;
  logic [31:0]         pair_count;
  logic [31:0]         late_count;
  logic [LANES-1:0]    minus_previous;
  logic                minus_end;
  int                  end_lane;
  int                  show_wait;
  int                  capture_wait;
  logic                pair_bit;
  logic                shown_bit;
  logic                pending;
  int                  show_left;
  int                  capture_left;
  logic                stale_bit;
  string               file_name;

  initial begin
    file_name        = $sformatf("antenna%0d_de.hex", INDEX);
    de_delay_ns      = '0;
    change_mode      = CHANGE_LAST_MINUS;
    play_acknowledge = 1'b0;
    active           = 1'b0;
    index            = '0;
    pair_count       = '0;
    late_count       = '0;
    minus_previous   = '0;
    pending          = 1'b0;
    shown_bit        = 1'b0;
    stale_bit        = 1'b0;
    show_left        = 0;
    capture_left     = 0;
  end

  // end of int_minus, as nanosecond lane of the current cycle
  always_comb begin
    minus_end = 1'b0;
    end_lane  = 0;
    if (minus_previous[LANES-1] && !led_int_minus[0]) begin
      minus_end = 1'b1;
    end else if (led_int_minus != '0 && !led_int_minus[LANES-1]) begin
      minus_end = 1'b1;
      for (int lane = 0; lane < LANES - 1; lane++) begin
        if (led_int_minus[lane]) begin
          end_lane = lane + 1;
        end
      end
    end
  end

  // cycles from the end cycle until the bit shows and until the capture edge
  always_comb begin
    case (change_mode)
      CHANGE_SEEN_END: show_wait = 1;
      CHANGE_FIRST_CLEAR: show_wait = end_lane == 0 ? 1 : 2;
      default: show_wait = end_lane == 0 ? 0 : 1;
    endcase
    capture_wait = (end_lane + int'(de_delay_ns)) / LANES;
  end

  assign pair_bit = active && memory[index[DEPTH_LOG2-1:0]];

  // the bit is inverted after its capture edge, so that a late capture reads the wrong value
  always_comb begin
    if (minus_end && show_wait == 0) begin
      led_de = pair_bit;
    end else if (pending && show_left == 0) begin
      led_de = shown_bit;
    end else begin
      led_de = stale_bit;
    end
  end

  always @(posedge clk) begin
    minus_previous <= led_int_minus;

    if (play_request != play_acknowledge) begin
      play_acknowledge <= play_request;
      if (length != '0) begin
        $readmemh(file_name, memory);
      end
      active     <= length != '0;
      index      <= '0;
      pair_count <= '0;
      late_count <= '0;
      pending    <= 1'b0;
      stale_bit  <= 1'b0;
    end else begin
      if (pending) begin
        if (capture_left == 0) begin
          pending   <= 1'b0;
          stale_bit <= !shown_bit;
          if (show_left != 0) begin
            late_count <= late_count + 32'd1;
          end
        end else begin
          capture_left <= capture_left - 1;
        end
        if (show_left != 0) begin
          show_left <= show_left - 1;
        end
      end

      if (minus_end) begin
        pair_count <= pair_count + 32'd1;
        if (active) begin
          index <= index + 1'b1;
          if (index == length - 1'b1) begin
            active <= 1'b0;
          end
        end
        if (capture_wait == 0) begin
          stale_bit <= !pair_bit;
          if (show_wait != 0) begin
            late_count <= late_count + 32'd1;
          end
        end else begin
          pending      <= 1'b1;
          shown_bit    <= pair_bit;
          show_left    <= show_wait == 0 ? 0 : show_wait - 1;
          capture_left <= capture_wait - 1;
        end
      end
    end
  end

endmodule
