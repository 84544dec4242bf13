module itc_ctl_apb
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    input  logic                          reg_apb_err,
    input  logic                          reg_apb_cmd,
    input  cir_apb_req_t                  reg_apb_cir,
    input  led_rd_req_t                   reg_apb_ade,
    input  logic         [APB_DATA_W-1:0] reg_apb_rdata,
    input  logic                          chk_apb_code_current,
    output logic         [APB_ADDR_W-1:0] apb_reg_addr,
    output logic                          apb_reg_read,
    output logic                          apb_reg_write,

    output cir_apb_req_t ctl_cir_rd,
    input  cir_apb_rsp_t cir_ctl_rd,
    output led_rd_req_t  ctl_led_rd,
    input  led_rd_rsp_t  led_ctl_rd
);

  localparam int unsigned WAIT_W = 6;
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = '1;

  typedef enum logic [1:0] {
    APB_IDLE   = 2'd0,
    APB_WINDOW = 2'd1,
    APB_DONE   = 2'd2,
    APB_HOLD   = 2'd3
  } apb_state_e;

  apb_state_e                  state_q;
  logic       [APB_ADDR_W-1:0] addr_q;
  logic                        write_q;
  logic                        window_q;
  logic                        window_cir_q;
  logic       [    WAIT_W-1:0] wait_q;
  logic       [APB_DATA_W-1:0] window_data_q;
  logic                        pslverr_q;
  logic                        transfer_start;
  logic                        window_read;
  logic                        command_hold;
  logic                        window_answer;
  logic                        window_err;
  logic       [APB_DATA_W-1:0] window_data;
  logic                        window_timeout;

  // a transfer starts on psel alone, so an access phase that was pending
  // across the reset release is still answered
  assign transfer_start = psel && state_q == APB_IDLE;
  assign window_read    = !pwrite && !reg_apb_err && (reg_apb_cir.req || reg_apb_ade.req);

  // a command waits for the code sidelobe result of the present staging fields
  assign command_hold   = pwrite && !reg_apb_err && reg_apb_cmd && !chk_apb_code_current;

  assign window_answer  = window_cir_q ? cir_ctl_rd.valid : led_ctl_rd.valid;
  assign window_err     = window_cir_q ? cir_ctl_rd.err : led_ctl_rd.err;
  assign window_data    = window_cir_q ? cir_ctl_rd.data : APB_DATA_W'(led_ctl_rd.data);
  assign window_timeout = wait_q == WAIT_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= APB_IDLE;
      addr_q        <= '0;
      write_q       <= 1'b0;
      window_q      <= 1'b0;
      window_cir_q  <= 1'b0;
      wait_q        <= '0;
      window_data_q <= '0;
      pslverr_q     <= 1'b0;
    end else begin
      unique case (state_q)
        APB_IDLE: begin
          if (transfer_start) begin
            if (window_read) begin
              state_q <= APB_WINDOW;
            end else if (command_hold) begin
              state_q <= APB_HOLD;
            end else begin
              state_q <= APB_DONE;
            end
            addr_q       <= paddr;
            write_q      <= pwrite;
            window_q     <= window_read;
            window_cir_q <= reg_apb_cir.req;
            wait_q       <= '0;
            pslverr_q    <= reg_apb_err;
          end
        end
        APB_WINDOW: begin
          wait_q <= wait_q + 1'b1;
          if (window_answer || window_timeout) begin
            state_q       <= APB_DONE;
            window_data_q <= (window_answer && !window_err) ? window_data : '0;
            pslverr_q     <= !window_answer || window_err;
          end
        end
        APB_HOLD: begin
          if (chk_apb_code_current) begin
            state_q <= APB_DONE;
          end
        end
        APB_DONE: begin
          state_q       <= APB_IDLE;
          window_q      <= 1'b0;
          window_data_q <= '0;
          pslverr_q     <= 1'b0;
        end
      endcase
    end
  end

  // read data come from the registers in the access cycle itself
  assign pready  = state_q == APB_DONE;
  assign pslverr = pready && pslverr_q;

  always_comb begin
    prdata = '0;
    if (pready && !write_q && !pslverr_q) begin
      prdata = window_q ? window_data_q : reg_apb_rdata;
    end
  end

  // register side effects at completion
  assign apb_reg_addr  = addr_q;
  assign apb_reg_read  = pready && !write_q && !window_q && !pslverr_q;
  assign apb_reg_write = pready && psel && penable && write_q && !pslverr_q;

  // window read request pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_cir_rd <= '0;
      ctl_led_rd <= '0;
    end else if (transfer_start || ctl_cir_rd.req || ctl_led_rd.req) begin
      ctl_cir_rd     <= reg_apb_cir;
      ctl_cir_rd.req <= transfer_start && window_read && reg_apb_cir.req;
      ctl_led_rd     <= reg_apb_ade;
      ctl_led_rd.req <= transfer_start && window_read && !reg_apb_cir.req;
    end
  end

endmodule
