module itc_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic release_s0;
  logic release_s1;

  // asynchronous assert, release after two edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_s0 <= 1'b0;
      release_s1 <= 1'b0;
    end else begin
      release_s0 <= 1'b1;
      release_s1 <= release_s0;
    end
  end

  assign rst_sync_n = release_s1;

endmodule
