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

  // The model's depth is the join's own queue depth
  always @(*) begin
    assert (DEPTH == u_join.DEPTH);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (out_valid == paired);
      assert (u_join.u_rec_fifo.fill == recs);
      assert (u_join.u_met_fifo.fill == mets);
    end
  end

  // ==========================================================================
  // Pairing
  // ==========================================================================
  // Each side is modelled as an in-order queue of sequence numbers and
  // metrics. The view that leaves carries the oldest record and the oldest
  // metric of the cycle in which it was paired.
  localparam SEQ_LSB = MBT_REC_SEQ_LSB;
  localparam MET_LSB = MBT_REC_METRIC_LSB;

  reg [MBT_SEQ_W-1:0] rec_seq          [0:DEPTH-1];
  reg [  MBT_P_W-1:0] met_value        [0:DEPTH-1];
  reg [MBT_SEQ_W-1:0] out_seq_expected;
  reg [  MBT_P_W-1:0] out_met_expected;
  integer i;

  always @(posedge clk) begin
    if (pair) begin
      out_seq_expected <= rec_seq[0];
      out_met_expected <= met_value[0];
      for (i = 0; i < DEPTH - 1; i = i + 1) begin
        rec_seq[i]   <= rec_seq[i+1];
        met_value[i] <= met_value[i+1];
      end
    end
    if (rec_valid) rec_seq[recs-(pair ? 3'd1 : 3'd0)] <= rec[SEQ_LSB+:MBT_SEQ_W];
    if (met_valid) met_value[mets-(pair ? 3'd1 : 3'd0)] <= metric;
  end

  wire [1:0] rec_read = u_join.u_rec_fifo.rd_ptr;
  wire [1:0] met_read = u_join.u_met_fifo.rd_ptr;
  wire [1:0] rec_write = rec_read + recs[1:0];
  wire [1:0] met_write = met_read + mets[1:0];
  wire [MBT_REC_W-1:0] rec_entry [0:DEPTH-1];
  wire [  MBT_P_W-1:0] met_entry [0:DEPTH-1];

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      assign rec_entry[slot] = u_join.u_rec_fifo.mem[rec_read+slot];
      assign met_entry[slot] = u_join.u_met_fifo.mem[met_read+slot];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        assert (out_rec[SEQ_LSB+:MBT_SEQ_W] == out_seq_expected);
        assert (out_rec[MET_LSB+:MBT_P_W] == out_met_expected);
      end

      // induction invariants
      assert (recs <= DEPTH);
      assert (mets <= DEPTH);
      assert (u_join.u_rec_fifo.wr_ptr == rec_write);
      assert (u_join.u_met_fifo.wr_ptr == met_write);
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (i < recs) assert (rec_entry[i][SEQ_LSB+:MBT_SEQ_W] == rec_seq[i]);
        if (i < mets) assert (met_entry[i] == met_value[i]);
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  // A view leaves 2 cycles after a later record, a later metric, and both
  // halves in one cycle, and either queue fills.
  wire      rec_later = rec_valid && !met_valid && (recs == 3'd0) && (mets != 3'd0);
  wire      met_later = met_valid && !rec_valid && (mets == 3'd0) && (recs != 3'd0);
  wire      both_now = rec_valid && met_valid && (recs == 3'd0) && (mets == 3'd0);
  reg [2:1] rec_later_age;
  reg [2:1] met_later_age;
  reg [2:1] both_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_later_age <= 2'b00;
      met_later_age <= 2'b00;
      both_age      <= 2'b00;
    end else begin
      rec_later_age <= {rec_later_age[1], rec_later};
      met_later_age <= {met_later_age[1], met_later};
      both_age      <= {both_age[1], both_now};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (out_valid && rec_later_age[2]);
      cover (out_valid && met_later_age[2]);
      cover (out_valid && both_age[2]);
      cover (recs == DEPTH);
      cover (mets == DEPTH);
    end
  end

endmodule
