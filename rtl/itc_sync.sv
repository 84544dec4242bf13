module itc_sync #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] meta_s0;
  logic [WIDTH-1:0] meta_s1;

  // two-flop synchronizer, bits are synchronized independently
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s0 <= '0;
      meta_s1 <= '0;
    end else begin
      meta_s0 <= d;
      meta_s1 <= meta_s0;
    end
  end

  assign q = meta_s1;

endmodule
