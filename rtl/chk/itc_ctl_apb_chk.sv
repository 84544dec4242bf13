// verilator lint_off SYNCASYNCNET
// the assertions sample rst_n in their disable condition, the trackers reset on it
module itc_ctl_apb_chk
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic         [APB_ADDR_W-1:0] paddr,
    input logic         [APB_DATA_W-1:0] prdata,
    input logic                          pready,
    input logic                          pslverr,
    input logic                          reg_apb_err,
    input logic                          reg_apb_cmd,
    input logic                          chk_apb_code_current,
    input cir_apb_req_t                  reg_apb_cir,
    input led_rd_req_t                   reg_apb_ade,
    input logic         [APB_DATA_W-1:0] reg_apb_rdata,
    input logic         [APB_ADDR_W-1:0] apb_reg_addr,
    input logic                          apb_reg_read,
    input logic                          apb_reg_write,
    input cir_apb_req_t                  ctl_cir_rd,
    input cir_apb_rsp_t                  cir_ctl_rd,
    input led_rd_req_t                   ctl_led_rd,
    input led_rd_rsp_t                   led_ctl_rd
    /* verilator lint_on UNUSEDSIGNAL */
);

  // setup, one idle cycle, 63 cycles of window wait and the answer
  localparam int unsigned READY_BOUND = 65;

  logic                  decode_window;
  logic                  transfer_end;
  logic [           1:0] requests_q;
  logic                  answered_q;
  logic                  answer_err_q;
  logic [APB_DATA_W-1:0] answer_data_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  assign decode_window = !pwrite && !reg_apb_err && (reg_apb_cir.req || reg_apb_ade.req);
  assign transfer_end  = psel && penable && pready;

  // window requests and answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests_q    <= '0;
      answered_q    <= 1'b0;
      answer_err_q  <= 1'b0;
      answer_data_q <= '0;
    end else if (transfer_end || !psel) begin
      requests_q    <= '0;
      answered_q    <= 1'b0;
      answer_err_q  <= 1'b0;
      answer_data_q <= '0;
    end else begin
      if ((ctl_cir_rd.req || ctl_led_rd.req) && requests_q != '1) begin
        requests_q <= requests_q + 2'd1;
      end
      if (!answered_q && (cir_ctl_rd.valid || led_ctl_rd.valid)) begin
        answered_q    <= 1'b1;
        answer_err_q  <= cir_ctl_rd.valid ? cir_ctl_rd.err : led_ctl_rd.err;
        answer_data_q <= cir_ctl_rd.valid ? cir_ctl_rd.data : APB_DATA_W'(led_ctl_rd.data);
      end
    end
  end

  // progress
  a_ready_bound :
  assert property (psel && !penable |-> ##[1:READY_BOUND] pready);

  a_no_data_idle :
  assert property (!pready |-> prdata == '0);

  // a command completes only on a current code sidelobe result
  a_command_current :
  assert property (transfer_end && pwrite && reg_apb_cmd && !reg_apb_err |-> $past(
      chk_apb_code_current
  ));

  // one request per window read
  a_request_decoded :
  assert property (ctl_cir_rd.req || ctl_led_rd.req |-> decode_window
                   && (ctl_cir_rd.req ? reg_apb_cir.req : reg_apb_ade.req));

  a_request_count :
  assert property (transfer_end |-> requests_q == (decode_window ? 2'd1 : 2'd0));

  // a window read ends with its answer, or with PSLVERR and zero data
  a_window_error :
  assert property (transfer_end && decode_window |-> pslverr == (!answered_q || answer_err_q));

  a_window_data :
  assert property (transfer_end && decode_window |-> prdata == ((answered_q && !answer_err_q)
                   ? answer_data_q : '0));

  // register side effects at completion
  a_register_end :
  assert property (transfer_end && !decode_window |-> pslverr == reg_apb_err
                   && apb_reg_write == (pwrite && !reg_apb_err)
                   && apb_reg_read == (!pwrite && !reg_apb_err) && apb_reg_addr == paddr);

  a_register_data :
  assert property (transfer_end && !decode_window && !pwrite && !reg_apb_err |-> prdata
                   == reg_apb_rdata);

  a_register_alone :
  assert property (apb_reg_write || apb_reg_read |-> transfer_end && !decode_window);

endmodule

bind itc_ctl_apb itc_ctl_apb_chk u_ctl_apb_chk (.*);
