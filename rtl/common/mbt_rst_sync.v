// ============================================================================
// mbt_rst_sync.v : reset synchronizer wrapper
// ============================================================================

module mbt_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // Assertion is asynchronous, release is taken through two flops so that
  // every register leaves reset on the same edge.
  reg [1:0] mbt_rst_sync_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      mbt_rst_sync_q <= 2'b00;
    end else begin
      mbt_rst_sync_q <= {mbt_rst_sync_q[0], 1'b1};
    end
  end

  assign rst_out_n = mbt_rst_sync_q[1];

endmodule
