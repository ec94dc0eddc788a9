// ============================================================================
// fit_contract.sv : fit latency contract for the top proof
// ============================================================================

module mbt_fit #(
    parameter OPPOSITE_ON = 1
) (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_lookahead,
    mbt_reg_cfg_fit_det_floor,
    mbt_reg_drv_window,
    mbt_reg_shd_p_ref,
    mbt_reg_shd_blend,
    mbt_reg_shd_opp_weight,
    mbt_join_rec_valid,
    mbt_join_rec,
    mbt_fit_rec_valid,
    mbt_fit_rec
);

  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [31:0] mbt_reg_cfg_fit_det_floor;
  input wire [MBT_WINDOW_W-1:0] mbt_reg_drv_window;
  input wire [MBT_P_W-1:0] mbt_reg_shd_p_ref;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_blend;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_opp_weight;
  input wire mbt_join_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_join_rec;
  output wire mbt_fit_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_fit_rec;

  // Records MBT_FIT_II cycles apart or more leave MBT_FIT_LAT cycles later
  // with their sequence number, in both builds (lat:unit_latency:fit and
  // fit_min)
  wire [MBT_REC_W-1:0] rec_free;
  wire [MBT_SEQ_W-1:0] out_seq;
  reg  [MBT_REC_W-1:0] rec_out;

  fixed_latency #(
      .LAT(MBT_FIT_LAT),
      .GAP(MBT_FIT_II)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_join_rec_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   (mbt_join_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
      .out_valid(mbt_fit_rec_valid),
      .out_kind (),
      .out_seq  (out_seq)
  );

  always @(*) begin
    rec_out = rec_free;
    rec_out[MBT_REC_SEQ_LSB+:MBT_SEQ_W] = out_seq;
  end

  assign mbt_fit_rec = rec_out;

endmodule
