// ============================================================================
// mbt_view_join.v : joins view records with their metric
// ============================================================================

module mbt_view_join (
    clk,
    rst_n,
    mbt_zrf_rec_valid,
    mbt_zrf_rec,
    mbt_red_valid,
    mbt_red_metric,
    mbt_join_rec_valid,
    mbt_join_rec
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_zrf_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_zrf_rec;
  input wire mbt_red_valid;
  input wire [MBT_P_W-1:0] mbt_red_metric;
  output reg mbt_join_rec_valid;
  output reg [MBT_REC_W-1:0] mbt_join_rec;

  // Records and metrics arrive in view order, one of each per accepted view,
  // by paths of different fixed latency. Either may come first, so each side
  // waits in its own queue. Two views at most are ever in flight between
  // ingest and this point; the queues are four deep.
  localparam DEPTH = 4;
  localparam COUNT_W = 3;

  wire mbt_join_rec_empty;
  wire mbt_join_rec_full;
  wire [MBT_REC_W-1:0] mbt_join_rec_head;
  wire mbt_join_met_empty;
  wire mbt_join_met_full;
  wire [MBT_P_W-1:0] mbt_join_met_head;
  wire [2:0] mbt_join_rec_count;
  wire [2:0] mbt_join_met_count;
  wire mbt_join_fire;

  // Fill levels are for the bound checker only
  wire                 mbt_join_unused_fill = &{1'b0, mbt_join_rec_full, mbt_join_met_full, mbt_join_rec_count, mbt_join_met_count};

  assign mbt_join_fire = !mbt_join_rec_empty && !mbt_join_met_empty;

  mbt_fifo #(
      .WIDTH  (MBT_REC_W),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_zrf_rec_valid),
      .push_data(mbt_zrf_rec),
      .pop      (mbt_join_fire),
      .pop_data (mbt_join_rec_head),
      .empty    (mbt_join_rec_empty),
      .full     (mbt_join_rec_full),
      .count    (mbt_join_rec_count)
  );

  mbt_fifo #(
      .WIDTH  (MBT_P_W),
      .DEPTH  (DEPTH),
      .COUNT_W(COUNT_W)
  ) u_met_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_red_valid),
      .push_data(mbt_red_metric),
      .pop      (mbt_join_fire),
      .pop_data (mbt_join_met_head),
      .empty    (mbt_join_met_empty),
      .full     (mbt_join_met_full),
      .count    (mbt_join_met_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_join_rec_valid <= 1'b0;
      mbt_join_rec       <= {MBT_REC_W{1'b0}};
    end else begin
      mbt_join_rec_valid <= mbt_join_fire;
      if (mbt_join_fire) begin
        mbt_join_rec <= mbt_join_rec_head;
        mbt_join_rec[MBT_REC_METRIC_LSB+:MBT_P_W] <= mbt_join_met_head;
      end
    end
  end

endmodule
