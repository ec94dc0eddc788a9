// ============================================================================
// mbt_view_join_sva.sv : join assertions
// ============================================================================

module mbt_view_join_sva #(
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire mbt_zrf_rec_valid,
    input wire mbt_red_valid,
    input wire mbt_join_rec_valid
);

  // Records and metrics waiting, counted from the ports
  int unsigned recs;
  int unsigned mets;
  wire pair = (recs != 0) && (mets != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recs <= 0;
      mets <= 0;
    end else begin
      recs <= recs + (mbt_zrf_rec_valid ? 1 : 0) - (pair ? 1 : 0);
      mets <= mets + (mbt_red_valid ? 1 : 0) - (pair ? 1 : 0);
    end
  end

  // no side runs more than the queue depth ahead
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) recs <= DEPTH && mets <= DEPTH);

  // a view leaves 2 cycles after its later half
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) pair |=> mbt_join_rec_valid);
  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_join_rec_valid |-> $past(pair));

endmodule

bind mbt_view_join mbt_view_join_sva #(
    .DEPTH(DEPTH)
) u_view_join_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .mbt_zrf_rec_valid (mbt_zrf_rec_valid),
    .mbt_red_valid     (mbt_red_valid),
    .mbt_join_rec_valid(mbt_join_rec_valid)
);
