module itc_tb_antenna #(
  parameter int INDEX             = 0,
  parameter int ADC_DEPTH_LOG2    = 19,
  parameter int DE_DEPTH_LOG2     = 14,
  parameter int TX_DEPTH_LOG2     = 18,
  parameter int STROBE_DEPTH_LOG2 = 16,
  parameter int EVENT_DEPTH_LOG2  = 12
) (
  input logic        clk,
  input logic [39:0] tb_time,
  input logic [39:0] tb_time_next,
  input logic        tb_sync
);

  localparam int LANES       = 3;
  localparam int SAMPLE_BITS = 6;

  // written from cocotb
  /* verilator lint_off UNDRIVEN */
  logic        rst_n;
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  /* verilator lint_on UNDRIVEN */

  // read from cocotb
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0]                       apb_prdata;
  logic                              apb_pready;
  logic                              apb_pslverr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                              adc_valid;
  logic [LANES-1:0][SAMPLE_BITS-1:0] adc_i;
  logic [LANES-1:0][SAMPLE_BITS-1:0] adc_q;
  logic                              led_de;
  logic [LANES-1:0]                  led_int_plus;
  logic [LANES-1:0]                  led_int_minus;
  logic [LANES-1:0]                  led_dump;
  logic [LANES-1:0]                  led_reset;
  logic [4:0]                        agc_gain;
  logic                              agc_gain_update;
  logic                              agc_gain_settled;
  logic [LANES-1:0]                  tx_pulse_pos;
  logic [LANES-1:0]                  tx_pulse_neg;
  logic [5:0]                        tx_fine_delay;
  logic                              rf_rx_on;
  logic                              rf_tx_on;
  logic                              rf_listen_on;
  logic                              irq;

  logic                              tx_record;
  logic                              strobe_record;
  logic [3:0]                        event_state;
  logic [3:0]                        event_state_previous;
  logic                              event_record;

  itc_top u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .adc_valid       (adc_valid),
    .adc_i           (adc_i),
    .adc_q           (adc_q),
    .tb_time         (tb_time),
    .tb_sync         (tb_sync),
    .led_de          (led_de),
    .led_int_plus    (led_int_plus),
    .led_int_minus   (led_int_minus),
    .led_dump        (led_dump),
    .led_reset       (led_reset),
    .agc_gain        (agc_gain),
    .agc_gain_update (agc_gain_update),
    .agc_gain_settled(agc_gain_settled),
    .tx_pulse_pos    (tx_pulse_pos),
    .tx_pulse_neg    (tx_pulse_neg),
    .tx_fine_delay   (tx_fine_delay),
    .rf_rx_on        (rf_rx_on),
    .rf_tx_on        (rf_tx_on),
    .rf_listen_on    (rf_listen_on),
    .psel            (apb_psel),
    .penable         (apb_penable),
    .pwrite          (apb_pwrite),
    .paddr           (apb_paddr),
    .pwdata          (apb_pwdata),
    .pstrb           (apb_pstrb),
    .pprot           (apb_pprot),
    .prdata          (apb_prdata),
    .pready          (apb_pready),
    .pslverr         (apb_pslverr),
    .irq             (irq)
  );

  // stimulus
  itc_tb_adc_player #(
    .INDEX      (INDEX),
    .DEPTH_LOG2 (ADC_DEPTH_LOG2),
    .LANES      (LANES),
    .SAMPLE_BITS(SAMPLE_BITS)
  ) u_adc_player (
    .clk         (clk),
    .tb_time_next(tb_time_next),
    .adc_valid   (adc_valid),
    .adc_i       (adc_i),
    .adc_q       (adc_q)
  );

  itc_tb_de_player #(
    .INDEX     (INDEX),
    .DEPTH_LOG2(DE_DEPTH_LOG2),
    .LANES     (LANES)
  ) u_de_player (
    .clk          (clk),
    .led_int_minus(led_int_minus),
    .led_de       (led_de)
  );

  itc_tb_settle u_settle (
    .clk             (clk),
    .agc_gain_update (agc_gain_update),
    .agc_gain_settled(agc_gain_settled)
  );

  // recorders
  assign tx_record     = (tx_pulse_pos | tx_pulse_neg) != '0;
  assign strobe_record = (led_int_plus | led_int_minus | led_dump | led_reset) != '0;

  itc_tb_recorder #(
    .NAME      ("tx"),
    .INDEX     (INDEX),
    .DATA_WIDTH(12),
    .DEPTH_LOG2(TX_DEPTH_LOG2)
  ) u_tx_recorder (
    .clk    (clk),
    .tb_time(tb_time),
    .record (tx_record),
    .data   ({tx_fine_delay, tx_pulse_neg, tx_pulse_pos})
  );

  itc_tb_recorder #(
    .NAME      ("strobe"),
    .INDEX     (INDEX),
    .DATA_WIDTH(12),
    .DEPTH_LOG2(STROBE_DEPTH_LOG2)
  ) u_strobe_recorder (
    .clk    (clk),
    .tb_time(tb_time),
    .record (strobe_record),
    .data   ({led_reset, led_dump, led_int_minus, led_int_plus})
  );

  itc_tb_recorder #(
    .NAME      ("gain"),
    .INDEX     (INDEX),
    .DATA_WIDTH(5),
    .DEPTH_LOG2(EVENT_DEPTH_LOG2)
  ) u_gain_recorder (
    .clk    (clk),
    .tb_time(tb_time),
    .record (agc_gain_update),
    .data   (agc_gain)
  );

  // level outputs are logged on every change
  assign event_state  = {irq, rf_listen_on, rf_tx_on, rf_rx_on};
  assign event_record = event_state != event_state_previous;

  initial event_state_previous = '0;

  always @(posedge clk) begin
    event_state_previous <= event_state;
  end

  itc_tb_recorder #(
    .NAME      ("event"),
    .INDEX     (INDEX),
    .DATA_WIDTH(4),
    .DEPTH_LOG2(EVENT_DEPTH_LOG2)
  ) u_event_recorder (
    .clk    (clk),
    .tb_time(tb_time),
    .record (event_record),
    .data   (event_state)
  );

endmodule
