// ============================================================================
// mbt_sync.v : two-flop synchronizer wrapper
// ============================================================================

module mbt_sync (
    input  wire clk,
    input  wire rst_n,
    input  wire sync_in,
    output wire sync_out
);

  // A library synchronizer cell can replace the two flops below. Nothing
  // else may sample sync_in.
  reg [1:0] mbt_sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_sync_q <= 2'b00;
    end else begin
      mbt_sync_q <= {mbt_sync_q[0], sync_in};
    end
  end

  assign sync_out = mbt_sync_q[1];

endmodule
