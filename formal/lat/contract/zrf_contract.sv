// ============================================================================
// zrf_contract.sv : z reference latency contract for the top proof
// ============================================================================

module mbt_zrf #(
    parameter ZREF_ON = 1
) (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_lookahead,
    mbt_reg_shd_z_origin,
    mbt_reg_shd_z_scale,
    mbt_reg_ztab_req,
    mbt_reg_ztab_we,
    mbt_reg_ztab_addr,
    mbt_reg_ztab_wdata,
    mbt_zrf_ztab_rdata,
    mbt_ang_rec_valid,
    mbt_ang_rec,
    mbt_zrf_rec_valid,
    mbt_zrf_rec
);

  `include "mbt_defs.vh"
  `include "mbt_zrf_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_COUCH_W-1:0] mbt_reg_shd_z_origin;
  input wire [MBT_ZRF_SCALE_W-1:0] mbt_reg_shd_z_scale;
  input wire mbt_reg_ztab_req;
  input wire mbt_reg_ztab_we;
  input wire [MBT_ZTAB_AW-1:0] mbt_reg_ztab_addr;
  input wire [MBT_ZTAB_W-1:0] mbt_reg_ztab_wdata;
  output wire [MBT_ZTAB_W-1:0] mbt_zrf_ztab_rdata;
  input wire mbt_ang_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_ang_rec;
  output wire mbt_zrf_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_zrf_rec;

  // Records MBT_ZRF_II cycles apart or more leave MBT_ZRF_LAT cycles later
  // with their sequence number, MBT_ZRF_LAT_OFF without the z reference
  // (lat:unit_latency:zrf and zrf_min)
  wire [MBT_REC_W-1:0] rec_free;
  wire [MBT_SEQ_W-1:0] out_seq;
  reg  [MBT_REC_W-1:0] rec_out;

  fixed_latency #(
      .LAT((ZREF_ON != 0) ? MBT_ZRF_LAT : MBT_ZRF_LAT_OFF),
      .GAP(MBT_ZRF_II)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_ang_rec_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   (mbt_ang_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
      .out_valid(mbt_zrf_rec_valid),
      .out_kind (),
      .out_seq  (out_seq)
  );

  always @(*) begin
    rec_out = rec_free;
    rec_out[MBT_REC_SEQ_LSB+:MBT_SEQ_W] = out_seq;
  end

  assign mbt_zrf_rec = rec_out;

endmodule
