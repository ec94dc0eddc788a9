// ============================================================================
// join_latency_formal.sv : proof harness, record and metric join
// ============================================================================

module join_latency_formal (
    clk,
    rec_valid,
    rec,
    met_valid,
    metric
);

  `include "mbt_defs.vh"

  localparam DEPTH = 4;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Records and metrics come in any cycle, each side at most four ahead of
  // the other, which is the depth of its queue.
  input wire clk;
  input wire rec_valid;
  input wire [MBT_REC_W-1:0] rec;
  input wire met_valid;
  input wire [MBT_P_W-1:0] metric;

  reg  first_cycle = 1'b1;
  wire rst_n = !first_cycle;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ==========================================================================
  // Join
  // ==========================================================================
  wire                 out_valid;
  wire [MBT_REC_W-1:0] out_rec;

  mbt_view_join u_join (
      .clk               (clk),
      .rst_n             (rst_n),
      .mbt_zrf_rec_valid (rec_valid),
      .mbt_zrf_rec       (rec),
      .mbt_red_valid     (met_valid),
      .mbt_red_metric    (metric),
      .mbt_join_rec_valid(out_valid),
      .mbt_join_rec      (out_rec)
  );

  // ==========================================================================
  // Model
  // ==========================================================================
  // A view is paired in the cycle after its later half arrives and leaves
  // in the cycle after that, 2 cycles after the later half.
  reg  [2:0] recs;
  reg  [2:0] mets;
  reg        paired;
  wire       pair = (recs != 3'd0) && (mets != 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recs   <= 3'd0;
      mets   <= 3'd0;
      paired <= 1'b0;
    end else begin
      recs   <= recs + (rec_valid ? 3'd1 : 3'd0) - (pair ? 3'd1 : 3'd0);
      mets   <= mets + (met_valid ? 3'd1 : 3'd0) - (pair ? 3'd1 : 3'd0);
      paired <= pair;
    end
  end

  always @(*) begin
    if (rec_valid) assume (recs < DEPTH || pair);
    if (met_valid) assume (mets < DEPTH || pair);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (out_valid == paired);
      assert (u_join.u_rec_fifo.fill == recs);
      assert (u_join.u_met_fifo.fill == mets);
    end
  end

endmodule
