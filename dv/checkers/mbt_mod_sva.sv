// ============================================================================
// mbt_mod_sva.sv : modulation unit assertions
// ============================================================================

module mbt_mod_sva (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_fit_rec_valid,
    mbt_fit_rec,
    mbt_ecg_weight,
    mbt_mod_rec_valid,
    mbt_mod_rec,
    mbt_mod_fifo_empty,
    mbt_mod_fifo_full,
    mbt_mod_out_fire,
    mbt_mod_weight,
    mbt_mod_mant,
    mbt_mod_shift_s15,
    mbt_mod_ecg_weight_s1,
    mbt_mod_mant_s12,
    mbt_mod_mant_s13,
    mbt_mod_use_ecg,
    mbt_mod_mul_use
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_mod_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic mbt_reg_cfg_load;
  input logic mbt_fit_rec_valid;
  input logic [MBT_REC_W-1:0] mbt_fit_rec;
  input logic [MBT_Q15_W-1:0] mbt_ecg_weight;
  input logic mbt_mod_rec_valid;
  input logic [MBT_REC_W-1:0] mbt_mod_rec;
  input logic mbt_mod_fifo_empty;
  input logic mbt_mod_fifo_full;
  input logic mbt_mod_out_fire;
  input logic [MBT_Q15_W-1:0] mbt_mod_weight;
  input logic [MBT_MOD_MANT_W-1:0] mbt_mod_mant;
  input logic [MBT_MOD_SHIFT_W-1:0] mbt_mod_shift_s15;
  input logic [MBT_Q15_W-1:0] mbt_mod_ecg_weight_s1;
  input logic [MBT_MOD_MANT_W-1:0] mbt_mod_mant_s12;
  input logic [MBT_MOD_MANT_W-1:0] mbt_mod_mant_s13;
  input logic mbt_mod_use_ecg;
  input logic [3:0] mbt_mod_mul_use;

  // MAREQ and FLAGS.ECG_REDUCED are the fields the unit writes
  localparam logic [MBT_REC_W-1:0] WRITTEN =
      ({{(MBT_REC_W - MBT_MA_W) {1'b0}}, {MBT_MA_W{1'b1}}} << MBT_REC_MAREQ_LSB) |
      ({{(MBT_REC_W - 1) {1'b0}}, 1'b1} << (MBT_REC_FLAGS_LSB + MBT_FLG_ECG_REDUCED));

  int unsigned since_record;
  logic        seen_record;
  int unsigned since_reset;

  // $past reaches back before reset, so history checks wait for it to fill.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 64) since_reset <= since_reset + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_record <= 0;
      seen_record  <= 1'b0;
    end else if (mbt_fit_rec_valid) begin
      since_record <= 1;
      seen_record  <= 1'b1;
    end else if (since_record < 1000) begin
      since_record <= since_record + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Handshake and FIFO
  // --------------------------------------------------------------------------
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid && seen_record |-> since_record >= MBT_MOD_II)
  else $error("records closer than MBT_MOD_II");

  a_fifo_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid |-> !mbt_mod_fifo_full || mbt_mod_out_fire)
  else $error("record pushed into a full FIFO");

  a_fifo_pop :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_mod_out_fire |-> !mbt_mod_fifo_empty)
  else $error("record popped from an empty FIFO");

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_cfg_load |-> mbt_mod_fifo_empty && !mbt_fit_rec_valid)
  else $error("configuration load with a record in flight");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid |-> ##MBT_MOD_LAT mbt_mod_rec_valid)
  else $error("record did not leave after MBT_MOD_LAT cycles");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_mod_rec_valid |-> $past(
      mbt_fit_rec_valid, MBT_MOD_LAT
  ))
  else $error("record without input");

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  a_weight_range :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_mod_weight <= MBT_Q15_ONE)
  else $error("window weight above 1.0");

  a_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset > 11 && $past(
      mbt_fit_rec_valid, 11
  ) |-> mbt_mod_mant >= MBT_Q15_ONE)
  else $error("mantissa below 1.0");

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset > 15 && $past(
      mbt_fit_rec_valid, 15
  ) |-> mbt_mod_shift_s15 >= 6'd8 && mbt_mod_shift_s15 <= 6'd55)
  else $error("shift outside 8 to 55");

  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_mod_rec_valid |-> (mbt_mod_rec & ~WRITTEN) == $past(
      mbt_fit_rec & ~WRITTEN, MBT_MOD_LAT
  ))
  else $error("a field other than MAREQ and ECG_REDUCED changed");

  a_ecg_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_mod_rec_valid |-> mbt_mod_rec[MBT_REC_FLAGS_LSB+MBT_FLG_ECG_REDUCED] == ($past(
      mbt_ecg_weight, MBT_MOD_LAT
  ) < MBT_Q15_ONE))
  else $error("ECG_REDUCED does not match the sampled weight");

  // The weighted mantissa never exceeds the mantissa and equals it at full
  // weight.
  logic [MBT_MOD_MANT_W-1:0] mant_unweighted;

  always_ff @(posedge clk) mant_unweighted <= mbt_mod_mant_s12;

  a_ecg_mant :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_mod_mul_use[1] |-> mbt_mod_mant_s13 <= mant_unweighted &&
      (mbt_mod_ecg_weight_s1 != MBT_Q15_ONE || mbt_mod_mant_s13 == mant_unweighted))
  else $error("weighted mantissa out of range");

  a_multiplier_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({mbt_mod_mul_use, mbt_mod_use_ecg}))
  else $error("two uses of the shared multipliers in one cycle");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_mod_rec_valid && (&mbt_mod_rec[MBT_REC_MAREQ_LSB+:MBT_MA_W]));
  c_window_inside :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_mod_weight < MBT_Q15_ONE);
  c_ecg_reduced :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_mod_rec_valid && mbt_mod_rec[MBT_REC_FLAGS_LSB+MBT_FLG_ECG_REDUCED]);

endmodule

bind mbt_mod mbt_mod_sva u_mbt_mod_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mbt_reg_cfg_load     (mbt_reg_cfg_load),
    .mbt_fit_rec_valid    (mbt_fit_rec_valid),
    .mbt_fit_rec          (mbt_fit_rec),
    .mbt_ecg_weight       (mbt_ecg_weight),
    .mbt_mod_rec_valid    (mbt_mod_rec_valid),
    .mbt_mod_rec          (mbt_mod_rec),
    .mbt_mod_fifo_empty   (mbt_mod_fifo_empty),
    .mbt_mod_fifo_full    (mbt_mod_fifo_full),
    .mbt_mod_out_fire     (mbt_mod_out_fire),
    .mbt_mod_weight       (mbt_mod_weight),
    .mbt_mod_mant         (mbt_mod_mant),
    .mbt_mod_shift_s15    (mbt_mod_shift_s15),
    .mbt_mod_ecg_weight_s1(mbt_mod_ecg_weight_s1),
    .mbt_mod_mant_s12     (mbt_mod_mant_s12),
    .mbt_mod_mant_s13     (mbt_mod_mant_s13),
    .mbt_mod_use_ecg      (mbt_mod_use_ecg),
    .mbt_mod_mul_use      ({mbt_mod_use_q1, mbt_mod_use_exp, mbt_mod_use_mw, mbt_mod_use_q3})
);
