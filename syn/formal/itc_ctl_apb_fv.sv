module itc_ctl_apb_fv
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,

    input logic                          reg_apb_err,
    input logic                          reg_apb_cmd,
    input logic                          code_current,
    input cir_apb_req_t                  reg_apb_cir,
    input led_rd_req_t                   reg_apb_ade,
    input logic         [APB_DATA_W-1:0] reg_apb_rdata,

    input logic                  cir_answer,
    input logic                  cir_err,
    input logic [APB_DATA_W-1:0] cir_data,
    input logic                  led_answer,
    input logic                  led_err,
    input logic [ LED_ADE_W-1:0] led_data
);

  // a window answer counts if it comes 1 to 63 cycles after its request
  localparam int unsigned AGE_W = 7;
  localparam logic [AGE_W-1:0] ANSWER_AGE_MAX = 7'd63;
  localparam logic [AGE_W-1:0] READY_BOUND = 7'd65;

  // the code sidelobe result is never out of date for more than one pass
  localparam logic [AGE_W-1:0] PASS_CYCLES = 7'd10;

  logic         [APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic         [APB_ADDR_W-1:0] apb_reg_addr;
  logic                          apb_reg_read;
  logic                          apb_reg_write;
  cir_apb_req_t                  ctl_cir_rd;
  cir_apb_rsp_t                  cir_ctl_rd;
  led_rd_req_t                   ctl_led_rd;
  led_rd_rsp_t                   led_ctl_rd;

  itc_ctl_apb u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .reg_apb_err         (reg_apb_err),
      .reg_apb_cmd         (reg_apb_cmd),
      .reg_apb_cir         (reg_apb_cir),
      .reg_apb_ade         (reg_apb_ade),
      .reg_apb_rdata       (reg_apb_rdata),
      .chk_apb_code_current(code_current),
      .apb_reg_addr        (apb_reg_addr),
      .apb_reg_read        (apb_reg_read),
      .apb_reg_write       (apb_reg_write),
      .ctl_cir_rd          (ctl_cir_rd),
      .cir_ctl_rd          (cir_ctl_rd),
      .ctl_led_rd          (ctl_led_rd),
      .led_ctl_rd          (led_ctl_rd)
  );

  logic                  init_q = 1'b1;
  logic                  setup_q;
  logic                  waiting_q;
  logic                  decode_window;
  logic [     AGE_W-1:0] wait_count_q;
  logic [           1:0] requests_q;
  logic                  cir_open_q;
  logic                  led_open_q;
  logic [     AGE_W-1:0] cir_age_q;
  logic [     AGE_W-1:0] led_age_q;
  logic                  answered_q;
  logic                  answer_err_q;
  logic [APB_DATA_W-1:0] answer_data_q;
  logic                  transfer_end;
  logic                  decode_command;
  logic [     AGE_W-1:0] stale_q;
  logic                  current_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // requester
  always_ff @(posedge clk) begin
    setup_q   <= psel && !penable;
    waiting_q <= psel && penable && !pready;
  end

  assign decode_window = !pwrite && !reg_apb_err && (reg_apb_cir.req || reg_apb_ade.req);
  assign decode_command = pwrite && !reg_apb_err && reg_apb_cmd;

  always_comb begin
    assume (!penable || psel);
    assume (!(reg_apb_cir.req && reg_apb_ade.req));
    if (!init_q && setup_q) assume (psel && penable);
    if (!init_q && waiting_q) assume (psel && penable);
    if (!init_q && !setup_q && !waiting_q) assume (!penable);
  end

  // address, direction and decode hold for a whole transfer
  logic         [APB_ADDR_W-1:0] paddr_q;
  logic                          pwrite_q;
  logic                          err_q;
  logic                          cmd_q;
  cir_apb_req_t                  cir_q;
  led_rd_req_t                   ade_q;

  always_ff @(posedge clk) begin
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    err_q    <= reg_apb_err;
    cmd_q    <= reg_apb_cmd;
    cir_q    <= reg_apb_cir;
    ade_q    <= reg_apb_ade;
  end

  always_comb begin
    if (!init_q && (setup_q || waiting_q)) begin
      assume (paddr == paddr_q && pwrite == pwrite_q && reg_apb_err == err_q && reg_apb_cmd == cmd_q);
      assume (reg_apb_cir == cir_q && reg_apb_ade == ade_q);
    end
  end

  // responders answer once, 1 to 63 cycles after the request, or never
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cir_open_q <= 1'b0;
      led_open_q <= 1'b0;
      cir_age_q  <= '0;
      led_age_q  <= '0;
    end else begin
      if (ctl_cir_rd.req) begin
        cir_open_q <= 1'b1;
        cir_age_q  <= 7'd1;
      end else if (cir_answer || cir_age_q == ANSWER_AGE_MAX) begin
        cir_open_q <= 1'b0;
      end else if (cir_open_q) begin
        cir_age_q <= cir_age_q + 7'd1;
      end
      if (ctl_led_rd.req) begin
        led_open_q <= 1'b1;
        led_age_q  <= 7'd1;
      end else if (led_answer || led_age_q == ANSWER_AGE_MAX) begin
        led_open_q <= 1'b0;
      end else if (led_open_q) begin
        led_age_q <= led_age_q + 7'd1;
      end
    end
  end

  always_comb begin
    if (cir_answer) assume (rst_n && cir_open_q && !ctl_cir_rd.req);
    if (led_answer) assume (rst_n && led_open_q && !ctl_led_rd.req);
  end

  assign cir_ctl_rd.valid = cir_answer;
  assign cir_ctl_rd.err = cir_err;
  assign cir_ctl_rd.data = cir_data;
  assign led_ctl_rd.valid = led_answer;
  assign led_ctl_rd.err = led_err;
  assign led_ctl_rd.data = led_data;

  // no staging write completes during a CMD write, so the code sidelobe result is out of date
  // for at most PASS_CYCLES of its cycles, and it is free in every other cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q   <= '0;
      current_q <= 1'b0;
    end else begin
      stale_q   <= (psel && decode_command && !code_current) ? stale_q + 7'd1 : '0;
      current_q <= code_current;
    end
  end

  always_comb begin
    if (psel && decode_command && stale_q == PASS_CYCLES) assume (code_current);
  end

  // transfer bookkeeping
  assign transfer_end = psel && penable && pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q  <= '0;
      requests_q    <= '0;
      answered_q    <= 1'b0;
      answer_err_q  <= 1'b0;
      answer_data_q <= '0;
    end else if (transfer_end || !psel) begin
      wait_count_q  <= '0;
      requests_q    <= '0;
      answered_q    <= 1'b0;
      answer_err_q  <= 1'b0;
      answer_data_q <= '0;
    end else begin
      if (wait_count_q != '1) wait_count_q <= wait_count_q + 7'd1;
      if (ctl_cir_rd.req || ctl_led_rd.req) requests_q <= requests_q + 2'd1;
      if (!answered_q && (cir_answer || led_answer)) begin
        answered_q    <= 1'b1;
        answer_err_q  <= cir_answer ? cir_err : led_err;
        answer_data_q <= cir_answer ? cir_data : APB_DATA_W'(led_data);
      end
    end
  end

  // no transfer while in reset
  always_comb begin
    if (!rst_n) begin
      assert (!pready && !pslverr && !apb_reg_read && !apb_reg_write);
      assert (!ctl_cir_rd.req && !ctl_led_rd.req);
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      // completion within the bound, and only in an access phase
      assert (wait_count_q <= READY_BOUND);
      if (pready) assert (psel && penable);
      if (pslverr) assert (pready);
      if (pslverr) assert (prdata == '0);
      if (!pready) assert (prdata == '0);

      // one window request per window read, none for anything else
      assert (!(ctl_cir_rd.req && ctl_led_rd.req));
      assert (requests_q <= 2'd1);
      if (ctl_cir_rd.req) assert (reg_apb_cir.req && decode_window);
      if (ctl_led_rd.req) assert (reg_apb_ade.req && decode_window);
      if (transfer_end) begin
        assert (requests_q == (decode_window ? 2'd1 : 2'd0));
      end

      // window reads end with the answer, or with an error and zero data
      if (transfer_end && decode_window) begin
        assert (pslverr == (!answered_q || answer_err_q));
        assert (prdata == ((answered_q && !answer_err_q) ? answer_data_q : '0));
      end

      // register side effects, exactly at the completing edge
      if (transfer_end && !decode_window) begin
        assert (pslverr == reg_apb_err);
        assert (apb_reg_write == (pwrite && !reg_apb_err));
        assert (apb_reg_read == (!pwrite && !reg_apb_err));
        assert (apb_reg_addr == paddr);
        if (!pwrite && !reg_apb_err) assert (prdata == reg_apb_rdata);
      end
      if (apb_reg_write || apb_reg_read) assert (transfer_end && !decode_window);

      // a command completes only after a cycle with a current code sidelobe result
      if (transfer_end && decode_command) assert (current_q);
    end
  end

  // state of the port against the bookkeeping, which makes the proof inductive
  always_comb begin
    if (rst_n && !init_q) begin
      assert (stale_q <= PASS_CYCLES);
      if (u_dut.state_q == 2'd0) assert (wait_count_q == '0 && requests_q == '0 && !answered_q);
      if (u_dut.state_q != 2'd1) assert (!cir_open_q && !led_open_q);
      if (u_dut.state_q == 2'd3) begin
        assert (psel && penable && wait_count_q != '0 && wait_count_q <= stale_q);
        assert (u_dut.write_q && !u_dut.window_q && u_dut.addr_q == paddr && decode_command);
        assert (requests_q == '0 && !answered_q && !u_dut.pslverr_q);
      end
      if (u_dut.state_q == 2'd1) begin
        assert (wait_count_q == 7'(u_dut.wait_q) + 7'd1 && !answered_q);
        assert (psel && u_dut.window_q && !u_dut.write_q && u_dut.window_cir_q == reg_apb_cir.req);
        assert (u_dut.addr_q == paddr && decode_window);
        if (ctl_cir_rd.req || ctl_led_rd.req) begin
          assert (requests_q == '0 && u_dut.wait_q == '0 && !cir_open_q && !led_open_q);
        end else if (u_dut.window_cir_q) begin
          assert (requests_q == 2'd1 && cir_open_q && !led_open_q && cir_age_q == 7'(u_dut.wait_q));
        end else begin
          assert (requests_q == 2'd1 && led_open_q && !cir_open_q && led_age_q == 7'(u_dut.wait_q));
        end
      end
      if (u_dut.state_q == 2'd2) begin
        assert (psel && penable && wait_count_q != '0);
        assert (u_dut.window_q == decode_window && u_dut.write_q == pwrite);
        assert (u_dut.addr_q == paddr);
        if (u_dut.window_q) begin
          assert (requests_q == 2'd1 && !cir_open_q && !led_open_q);
          assert (u_dut.pslverr_q == (!answered_q || answer_err_q));
          assert (u_dut.window_data_q == ((answered_q && !answer_err_q) ? answer_data_q : '0));
        end else begin
          assert (requests_q == '0 && !answered_q && u_dut.pslverr_q == reg_apb_err);
          if (decode_command) assert (current_q);
        end
      end
    end
  end

  // reachability of the cases above
  logic reset_pending_q;

  always_ff @(posedge clk) begin
    if (init_q || transfer_end) begin
      reset_pending_q <= 1'b0;
    end else if (!rst_n && psel && penable) begin
      reset_pending_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      cover (transfer_end && decode_window && !answered_q);
      cover (transfer_end && decode_window && answered_q && !answer_err_q && reg_apb_cir.req);
      cover (transfer_end && decode_window && answered_q && answer_err_q && reg_apb_ade.req);
      cover (transfer_end && pwrite && !reg_apb_err);
      cover (transfer_end && !pwrite && reg_apb_err);
      cover (transfer_end && reset_pending_q);
      cover (transfer_end && decode_command && wait_count_q == 7'd2);
      cover (transfer_end && decode_command && wait_count_q == PASS_CYCLES + 7'd1);
    end
  end

endmodule
