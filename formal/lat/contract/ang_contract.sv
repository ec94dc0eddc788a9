// ============================================================================
// ang_contract.sv : angle latency contract for the top proof
// ============================================================================

module mbt_ang (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_lookahead,
    mbt_reg_drv_nom_incr,
    mbt_reg_commit_armed,
    mbt_ang_commit_slot,
    mbt_ing_rec_valid,
    mbt_ing_rec,
    mbt_ang_rec_valid,
    mbt_ang_rec
);

  `include "mbt_defs.vh"
  `include "mbt_ang_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_INCR_W-1:0] mbt_reg_drv_nom_incr;
  input wire mbt_reg_commit_armed;
  output wire mbt_ang_commit_slot;
  input wire mbt_ing_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_ing_rec;
  output wire mbt_ang_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_ang_rec;

  // Records MBT_ANG_II cycles apart or more leave MBT_ANG_LAT cycles later
  // with their sequence number, and the commit slot is offered only in stage
  // s9, one cycle before the record leaves (lat:unit_latency:ang)
  wire [MBT_REC_W-1:0] rec_free;
  wire [MBT_SEQ_W-1:0] out_seq;
  reg  [MBT_REC_W-1:0] rec_out;

  fixed_latency #(
      .LAT(MBT_ANG_LAT),
      .GAP(MBT_ANG_II)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_ing_rec_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   (mbt_ing_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
      .out_valid(mbt_ang_rec_valid),
      .out_kind (),
      .out_seq  (out_seq)
  );

  always @(*) begin
    rec_out = rec_free;
    rec_out[MBT_REC_SEQ_LSB+:MBT_SEQ_W] = out_seq;
  end

  assign mbt_ang_rec = rec_out;

  // attach stage
  wire                 attach_free;
  wire                 s9_valid = u_delay.valid[MBT_ANG_LAT-1];
  wire [MBT_SEQ_W-1:0] s9_seq = u_delay.seq[MBT_ANG_LAT-1];

  assign mbt_ang_commit_slot = attach_free && s9_valid;

endmodule
