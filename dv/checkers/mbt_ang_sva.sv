// ============================================================================
// mbt_ang_sva.sv : angle unit assertions
// ============================================================================

module mbt_ang_sva (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_cfg_lookahead,
    mbt_reg_commit_armed,
    mbt_ang_commit_slot,
    mbt_ang_attach,
    mbt_ing_rec_valid,
    mbt_ing_rec,
    mbt_ang_rec_valid,
    mbt_ang_rec,
    mbt_ang_valid_pipe,
    mbt_ang_valid_s9,
    mbt_ang_attach_block,
    mbt_ang_rot_s9,
    mbt_ang_pending,
    mbt_ang_div_left
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ang_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic mbt_reg_cfg_load;
  input logic [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input logic mbt_reg_commit_armed;
  input logic mbt_ang_commit_slot;
  input logic mbt_ang_attach;
  input logic mbt_ing_rec_valid;
  input logic [MBT_REC_W-1:0] mbt_ing_rec;
  input logic mbt_ang_rec_valid;
  input logic [MBT_REC_W-1:0] mbt_ang_rec;
  input logic [6:1] mbt_ang_valid_pipe;
  input logic mbt_ang_valid_s9;
  input logic mbt_ang_attach_block;
  input logic mbt_ang_rot_s9;
  input logic [1:0] mbt_ang_pending;
  input logic [4:0] mbt_ang_div_left;

  // --------------------------------------------------------------------------
  // Record spacing
  // --------------------------------------------------------------------------
  int unsigned since_record;
  logic        seen_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_record <= 0;
      seen_record  <= 1'b0;
    end else if (mbt_ing_rec_valid) begin
      since_record <= 1;
      seen_record  <= 1'b1;
    end else if (since_record < 1000) begin
      since_record <= since_record + 1;
    end
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ing_rec_valid && seen_record |-> since_record >= MBT_ANG_II)
  else $error("records closer than MBT_ANG_II");

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_cfg_load |-> !mbt_ing_rec_valid && (mbt_ang_valid_pipe == 6'd0) &&
      !mbt_ang_valid_s9 && !mbt_ang_rec_valid)
  else $error("configuration load with a record in flight");

  // --------------------------------------------------------------------------
  // Latency
  // --------------------------------------------------------------------------
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ing_rec_valid |-> ##MBT_ANG_LAT mbt_ang_rec_valid)
  else $error("record did not leave after MBT_ANG_LAT cycles");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_ang_rec_valid |-> $past(
      mbt_ing_rec_valid, MBT_ANG_LAT
  ))
  else $error("record without input");

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  wire good_out = !mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_PRED_ONLY];

  a_good_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid && good_out |->
      mbt_ang_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W] ==
      $past(
      mbt_ing_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W], MBT_ANG_LAT
  ) && mbt_ang_rec[MBT_REC_VIEW_LSB+:MBT_VIEW_W] == $past(
      mbt_ing_rec[MBT_REC_VIEW_LSB+:MBT_VIEW_W], MBT_ANG_LAT
  ))
  else $error("header of a good view changed");

  a_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid |-> mbt_ang_rec[MBT_REC_TARGET_LSB+:MBT_VIEW_W] ==
      mbt_ang_rec[MBT_REC_VIEW_LSB+:MBT_VIEW_W] + 32'(mbt_reg_cfg_lookahead))
  else $error("TARGET is not VIEW + d");

  a_trig_range :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_ang_rec_valid |-> $signed(
      mbt_ang_rec[MBT_REC_PSIN_LSB+:MBT_TRIG_W]
  ) <= 16384 && $signed(
      mbt_ang_rec[MBT_REC_PSIN_LSB+:MBT_TRIG_W]
  ) >= -16384 && $signed(
      mbt_ang_rec[MBT_REC_PCOS_LSB+:MBT_TRIG_W]
  ) <= 16384 && $signed(
      mbt_ang_rec[MBT_REC_PCOS_LSB+:MBT_TRIG_W]
  ) >= -16384)
  else $error("sin or cos out of range");

  // --------------------------------------------------------------------------
  // Mean increment
  // --------------------------------------------------------------------------
  a_quotient_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ing_rec_valid && (mbt_ang_pending == 2'd1) |-> mbt_ang_div_left == 5'd0)
  else $error("increment applied before the divider finished");

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------
  // The register unit attaches the commit when the slot meets its armed
  // signal, so angle must mark the record on exactly that AND.
  a_slot_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_commit_slot == (mbt_ang_valid_s9 && mbt_ang_rot_s9 && !mbt_ang_attach_block))
  else $error("commit slot is not the rotation start in s9");

  a_attach_is_slot_and_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_attach == (mbt_ang_commit_slot && mbt_reg_commit_armed))
  else $error("angle attaches apart from the slot and the armed commit");

  a_attach_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_attach |-> mbt_reg_commit_armed && mbt_ang_rot_s9 && mbt_ang_valid_s9 &&
      !mbt_ang_attach_block)
  else $error("commit attached without an armed commit at a rotation start");

  a_attach_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_attach && mbt_reg_commit_armed |=> !mbt_ang_attach)
  else $error("commit attached twice");

  a_commit_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid |-> mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT] ==
      $past(
      mbt_ang_attach
  ))
  else $error("commit flag and attach pulse disagree");

  a_commit_on_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid && mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT] |->
      mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_ROT_START])
  else $error("commit flag on a view that is not a rotation start");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_rot_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid && mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_ROT_START]);
  c_lookahead_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid &&
      mbt_ang_rec[MBT_REC_PANGLE_LSB+:MBT_ANGLE_W] < mbt_ang_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W]);
  c_bad_view_predicted :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ang_rec_valid && mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_PRED_ONLY]);
  c_commit_attached :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_ang_attach);

endmodule

bind mbt_ang mbt_ang_sva u_mbt_ang_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .mbt_reg_cfg_load       (mbt_reg_cfg_load),
    .mbt_reg_cfg_lookahead  (mbt_reg_cfg_lookahead),
    .mbt_reg_commit_armed   (mbt_reg_commit_armed),
    .mbt_ang_commit_slot    (mbt_ang_commit_slot),
    .mbt_ang_attach         (mbt_ang_attach),
    .mbt_ing_rec_valid      (mbt_ing_rec_valid),
    .mbt_ing_rec            (mbt_ing_rec),
    .mbt_ang_rec_valid      (mbt_ang_rec_valid),
    .mbt_ang_rec            (mbt_ang_rec),
    .mbt_ang_valid_pipe     (mbt_ang_valid_pipe),
    .mbt_ang_valid_s9       (mbt_ang_valid_s9),
    .mbt_ang_attach_block   (mbt_ang_attach_block),
    .mbt_ang_rot_s9         (mbt_ang_rot_s9),
    .mbt_ang_pending        (mbt_ang_pending),
    .mbt_ang_div_left       (u_div.mbt_ang_div_left)
);
