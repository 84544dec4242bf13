module itc_cir_lane
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic valid_s3,

    input logic                  engaged_s3,
    input logic                  update_s3,
    input logic                  trigg_s3,
    input logic        [    2:0] slot_s3,
    input logic        [    1:0] buffer_s3,
    input tap_t                  tap_s3,
    input logic signed [CIR_W:0] raw_i_s3,
    input logic signed [CIR_W:0] raw_q_s3,
    input cir_val_t              old_s3,
    input logic        [    3:0] rho_shift,

    output logic           write_s4,
    output logic     [2:0] write_slot_s4,
    output logic     [1:0] write_buffer_s4,
    output cir_val_t       write_value_s4,
    output tl_lane_t       tl_s5
);

  logic                    valid_s4;
  logic                    engaged_s4;
  logic                    update_s4;
  logic                    trigg_s4;
  logic        [      2:0] slot_s4;
  logic        [      1:0] buffer_s4;
  tap_t                    tap_s4;
  cir_val_t                old_s4;
  logic signed [  CIR_W:0] step_i_s4;
  logic signed [  CIR_W:0] step_q_s4;

  logic signed [  CIR_W:0] old_i_ext;
  logic signed [  CIR_W:0] old_q_ext;
  logic        [      3:0] shift;
  logic        [CIR_W-1:0] scaled_i;
  logic        [CIR_W-1:0] scaled_q;
  cir_val_t                sum;

  // stage a: trigg-leach differences
  assign old_i_ext = {old_s3.i[CIR_W-1], old_s3.i};
  assign old_q_ext = {1'b0, old_s3.q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engaged_s4 <= 1'b0;
      update_s4  <= 1'b0;
    end else begin
      engaged_s4 <= engaged_s3 && !flush;
      update_s4  <= update_s3 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (engaged_s3) begin
      trigg_s4  <= trigg_s3;
      slot_s4   <= slot_s3;
      buffer_s4 <= buffer_s3;
      old_s4    <= old_s3;
      step_i_s4 <= trigg_s3 ? raw_i_s3 - old_i_ext : raw_i_s3;
      step_q_s4 <= trigg_s3 ? raw_q_s3 - old_q_ext : raw_q_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      tap_s4 <= tap_s3;
    end
  end

  // stage b: scaled step added modulo 2^24
  // the low 24 bits are exact, because the trigg-leach result stays between the old state and its
  // target
  assign shift           = trigg_s4 ? rho_shift : 4'd0;
  assign scaled_i        = CIR_W'(step_i_s4 >>> shift);
  assign scaled_q        = CIR_W'(step_q_s4 >>> shift);
  assign sum.i           = old_s4.i + scaled_i;
  assign sum.q           = old_s4.q + scaled_q;

  assign write_s4        = update_s4;
  assign write_slot_s4   = slot_s4;
  assign write_buffer_s4 = buffer_s4;
  assign write_value_s4  = sum;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      tl_s5.tap <= tap_s4;
      if (update_s4 && trigg_s4) begin
        tl_s5.ef <= sum.i;
        tl_s5.ea <= sum.q;
      end else if (engaged_s4 && trigg_s4) begin
        tl_s5.ef <= old_s4.i;
        tl_s5.ea <= old_s4.q;
      end else begin
        tl_s5.ef <= '0;
        tl_s5.ea <= '0;
      end
    end
  end

endmodule
