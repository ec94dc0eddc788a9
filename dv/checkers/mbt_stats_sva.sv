// ============================================================================
// mbt_stats_sva.sv : block-level timing the per-rotation statistics use
// ============================================================================

module mbt_stats_sva (
    clk,
    rst_n,
    mbt_reg_enable,
    mbt_reg_heat_init,
    mbt_chk_rec_valid,
    mbt_chk_fin_valid,
    mbt_lim_heat,
    mbt_chk_heat,
    mbt_cmd_tvalid,
    mbt_cmd_tready,
    mbt_cmd_tlast,
    mbt_glk_frame_new_offer,
    mbt_glk_resend_offer,
    mbt_reg_frame_new,
    mbt_reg_frame_resend,
    mbt_glk_ack_late,
    mbt_glk_ack_unknown,
    mbt_glk_evt_valid,
    mbt_glk_evt_code
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HEAT_TAP = MBT_STAT_HEAT_TAP;

  input logic clk;
  input logic rst_n;
  input logic mbt_reg_enable;
  input logic mbt_reg_heat_init;
  input logic mbt_chk_rec_valid;
  input logic mbt_chk_fin_valid;
  input logic [MBT_HEAT_W-1:0] mbt_lim_heat;
  input logic [MBT_HEAT_W-1:0] mbt_chk_heat;
  input logic mbt_cmd_tvalid;
  input logic mbt_cmd_tready;
  input logic mbt_cmd_tlast;
  input logic mbt_glk_frame_new_offer;
  input logic mbt_glk_resend_offer;
  input logic mbt_reg_frame_new;
  input logic mbt_reg_frame_resend;
  input logic mbt_glk_ack_late;
  input logic mbt_glk_ack_unknown;
  input logic mbt_glk_evt_valid;
  input logic [MBT_EVT_CODE_W-1:0] mbt_glk_evt_code;

  // --------------------------------------------------------------------------
  // Link facts
  // --------------------------------------------------------------------------
  // A frame fact marks the transfer of a first byte, and an ack fact the
  // cycle its event leaves the link. The link offers the first byte and the
  // register unit forms the fact with the serializer's ready.
  logic first_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_due <= 1'b1;
    end else if (mbt_cmd_tvalid && mbt_cmd_tready) begin
      first_due <= mbt_cmd_tlast;
    end
  end

  a_frame_offer_first_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mbt_glk_frame_new_offer || mbt_glk_resend_offer) == (mbt_cmd_tvalid && first_due));

  a_frame_offer_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mbt_glk_frame_new_offer && mbt_glk_resend_offer));

  a_frame_fact_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_reg_frame_new == (mbt_glk_frame_new_offer && mbt_cmd_tready) &&
      mbt_reg_frame_resend == (mbt_glk_resend_offer && mbt_cmd_tready));

  a_frame_fact_first_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mbt_reg_frame_new || mbt_reg_frame_resend) == (mbt_cmd_tvalid && mbt_cmd_tready && first_due));

  a_frame_fact_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(mbt_reg_frame_new && mbt_reg_frame_resend));

  a_ack_late_fact :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_glk_ack_late == (mbt_glk_evt_valid && mbt_glk_evt_code == MBT_EVT_ACK_LATE));

  a_ack_unknown_fact :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_glk_ack_unknown == (mbt_glk_evt_valid && mbt_glk_evt_code == MBT_EVT_ACK_UNKNOWN));

  // --------------------------------------------------------------------------
  // Heat
  // --------------------------------------------------------------------------

  // The register unit takes the heat of a record HEAT_TAP cycles after the
  // record reaches the link, which is the cycle its final setpoint returns.
  // Any other change of the heat must come from the first-enable load or from
  // cooling while disabled, so no update by a final setpoint lands later.
  logic [HEAT_TAP-1:0] fin_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_pipe <= '0;
    end else begin
      fin_pipe <= {fin_pipe[HEAT_TAP-2:0], mbt_chk_fin_valid};
    end
  end

  a_fin_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_chk_fin_valid == mbt_chk_rec_valid);

  a_lim_heat_at_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $changed(mbt_lim_heat) |->
      fin_pipe[HEAT_TAP-1] || $past(mbt_reg_heat_init) || !$past(mbt_reg_enable));

  a_chk_heat_at_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $changed(mbt_chk_heat) |->
      fin_pipe[HEAT_TAP-1] || $past(mbt_reg_heat_init) || !$past(mbt_reg_enable));

  c_heat_update :
  cover property (@(posedge clk) disable iff (!rst_n)
      fin_pipe[HEAT_TAP-1] && $changed(mbt_lim_heat) && $changed(mbt_chk_heat));

endmodule

bind mbt_top mbt_stats_sva u_mbt_stats_sva (
    .clk                 (mbt_clk),
    .rst_n               (mbt_rst_sync_n),
    .mbt_reg_enable      (mbt_reg_enable),
    .mbt_reg_heat_init   (mbt_reg_heat_init),
    .mbt_chk_rec_valid   (mbt_chk_rec_valid),
    .mbt_chk_fin_valid   (mbt_chk_fin_valid),
    .mbt_lim_heat        (mbt_lim_heat),
    .mbt_chk_heat        (mbt_chk_heat),
    .mbt_cmd_tvalid      (mbt_cmd_tvalid),
    .mbt_cmd_tready      (mbt_cmd_tready),
    .mbt_cmd_tlast       (mbt_cmd_tlast),
    .mbt_glk_frame_new_offer(mbt_glk_frame_new_offer),
    .mbt_glk_resend_offer(mbt_glk_resend_offer),
    .mbt_reg_frame_new   (u_reg.mbt_reg_frame_new),
    .mbt_reg_frame_resend(u_reg.mbt_reg_frame_resend),
    .mbt_glk_ack_late    (mbt_glk_ack_late),
    .mbt_glk_ack_unknown (mbt_glk_ack_unknown),
    .mbt_glk_evt_valid   (mbt_glk_evt_valid),
    .mbt_glk_evt_code    (mbt_glk_evt_code)
);
