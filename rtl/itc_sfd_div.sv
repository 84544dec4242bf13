module itc_sfd_div #(
    parameter int unsigned NUM_W   = 48,
    parameter int unsigned COUNT_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                      start,
    input logic signed [  NUM_W-1:0] sum,
    input logic        [COUNT_W-1:0] count,

    output logic                    done,
    output logic signed [NUM_W-1:0] mean
);

  localparam int unsigned WIDE_W = NUM_W + 2;
  localparam int unsigned DEN_W = COUNT_W + 1;
  localparam int unsigned STEP_W = $clog2(WIDE_W + 1);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_PREPARE,
    DIV_STEP,
    DIV_SIGN
  } div_state_e;

  div_state_e               state;
  logic        [STEP_W-1:0] step;
  logic                     negative;
  logic signed [WIDE_W-1:0] rounded;
  logic        [WIDE_W-1:0] dividend;
  logic        [ DEN_W-1:0] divisor;
  logic        [ DEN_W-1:0] remainder;
  logic        [   DEN_W:0] trial;

  // (2S + A) / 2A
  assign rounded = (WIDE_W'(sum) <<< 1) + WIDE_W'($signed({1'b0, count}));
  assign trial   = {remainder, dividend[WIDE_W-1]} - (DEN_W + 1)'(divisor);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DIV_IDLE;
      step  <= '0;
      done  <= 1'b0;
    end else if (flush) begin
      state <= DIV_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        DIV_IDLE: begin
          if (start) begin
            state <= DIV_PREPARE;
          end
        end
        DIV_PREPARE: begin
          state <= DIV_STEP;
          step  <= '0;
        end
        DIV_STEP: begin
          step <= step + 1'b1;
          if (step == STEP_W'(WIDE_W - 1)) begin
            state <= DIV_SIGN;
          end
        end
        DIV_SIGN: begin
          state <= DIV_IDLE;
          done  <= 1'b1;
        end
        default: begin
          state <= DIV_IDLE;
        end
      endcase
    end
  end

  // a negative r is divided as ~r and the quotient inverted, as floor(r / D) = ~floor(~r / D)
  // quotient bits shift into the dividend as its bits leave
  always_ff @(posedge clk) begin
    if (start && state == DIV_IDLE) begin
      negative <= rounded[WIDE_W-1];
      divisor  <= {count, 1'b0};
      dividend <= rounded[WIDE_W-1] ? ~rounded : rounded;
    end
    if (state == DIV_PREPARE) begin
      remainder <= '0;
    end
    if (state == DIV_STEP) begin
      dividend <= {dividend[WIDE_W-2:0], !trial[DEN_W]};
      if (!trial[DEN_W]) begin
        remainder <= trial[DEN_W-1:0];
      end else begin
        remainder <= {remainder[DEN_W-2:0], dividend[WIDE_W-1]};
      end
    end
    if (state == DIV_SIGN) begin
      mean <= NUM_W'(negative ? ~dividend : dividend);
    end
  end

endmodule
