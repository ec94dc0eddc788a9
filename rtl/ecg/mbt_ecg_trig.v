// ============================================================================
// mbt_ecg_trig.v : R-wave trigger synchronizer and edge detector
// ============================================================================

module mbt_ecg_trig (
    clk,
    rst_n,
    mbt_ecg_trigger,
    mbt_ecg_edge
);

  input wire clk;
  input wire rst_n;
  input wire mbt_ecg_trigger;
  output reg mbt_ecg_edge;

  wire mbt_ecg_level;
  reg  mbt_ecg_level_prev;

  mbt_sync u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (mbt_ecg_trigger),
      .sync_out(mbt_ecg_level)
  );

  // The level history runs whatever the ECG enable, so a trigger already
  // high when the enable goes on gives no edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_level_prev <= 1'b0;
      mbt_ecg_edge       <= 1'b0;
    end else begin
      mbt_ecg_level_prev <= mbt_ecg_level;
      mbt_ecg_edge       <= mbt_ecg_level && !mbt_ecg_level_prev;
    end
  end

endmodule
