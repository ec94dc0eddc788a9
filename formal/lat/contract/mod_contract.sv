// ============================================================================
// mod_contract.sv : modulation latency contract for the top proof
// ============================================================================

module mbt_mod #(
    parameter ORGAN_WINDOW_ON = 1
) (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_shd_ma_ref,
    mbt_reg_shd_gamma,
    mbt_reg_shd_p_ref,
    mbt_reg_shd_organ_start,
    mbt_reg_shd_organ_width,
    mbt_reg_shd_organ_ramp,
    mbt_reg_shd_organ_floor,
    mbt_fit_rec_valid,
    mbt_fit_rec,
    mbt_ecg_weight,
    mbt_mod_rec_valid,
    mbt_mod_rec
);

  `include "mbt_defs.vh"
  `include "mbt_mod_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_ma_ref;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_gamma;
  input wire [MBT_P_W-1:0] mbt_reg_shd_p_ref;
  input wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_start;
  input wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_width;
  input wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_ramp;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_organ_floor;
  input wire mbt_fit_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_fit_rec;
  input wire [MBT_Q15_W-1:0] mbt_ecg_weight;
  output wire mbt_mod_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_mod_rec;

  // Records MBT_MOD_II cycles apart or more leave MBT_MOD_LAT cycles later
  // with their sequence number, in both builds (lat:unit_latency:mod and
  // mod_min)
  wire [MBT_REC_W-1:0] rec_free;
  wire [MBT_SEQ_W-1:0] out_seq;
  reg  [MBT_REC_W-1:0] rec_out;

  fixed_latency #(
      .LAT(MBT_MOD_LAT),
      .GAP(MBT_MOD_II)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_fit_rec_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   (mbt_fit_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
      .out_valid(mbt_mod_rec_valid),
      .out_kind (),
      .out_seq  (out_seq)
  );

  always @(*) begin
    rec_out = rec_free;
    rec_out[MBT_REC_SEQ_LSB+:MBT_SEQ_W] = out_seq;
  end

  assign mbt_mod_rec = rec_out;

endmodule
