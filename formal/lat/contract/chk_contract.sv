// ============================================================================
// chk_contract.sv : checker latency contract for the top proof
// ============================================================================

module mbt_chk (
    clk,
    rst_n,
    mbt_reg_enable,
    mbt_reg_cfg_load,
    mbt_reg_hist_clear,
    mbt_reg_heat_init,
    mbt_reg_safe_clear,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_view_period,
    mbt_reg_cfg_kv,
    mbt_reg_cfg_ma_min,
    mbt_reg_cfg_ma_max,
    mbt_reg_cfg_heat_kcool,
    mbt_reg_cfg_heat_kheat,
    mbt_reg_cfg_heat_shift,
    mbt_reg_cfg_heat_init,
    mbt_reg_shd_slew_up,
    mbt_reg_shd_slew_down,
    mbt_reg_shd_power_cap,
    mbt_reg_shd_heat_limit,
    mbt_reg_shd_budget,
    mbt_reg_shd_fallback,
    mbt_reg_drv_heat_recip,
    mbt_ing_rec_valid,
    mbt_ing_rec,
    mbt_ing_skip_end,
    mbt_ing_busy,
    mbt_glk_cause,
    mbt_mod_rec_valid,
    mbt_lim_rec_valid,
    mbt_lim_rec,
    mbt_chk_rec_valid,
    mbt_chk_rec,
    mbt_chk_fin_valid,
    mbt_chk_fin_ma,
    mbt_chk_safe,
    mbt_chk_fallback,
    mbt_chk_cause,
    mbt_chk_view_timeout,
    mbt_chk_heat,
    mbt_chk_evt_valid,
    mbt_chk_evt_code,
    mbt_chk_evt_seq,
    mbt_chk_evt_data
);

  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"
  `include "mbt_reg_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_enable;
  input wire mbt_reg_cfg_load;
  input wire mbt_reg_hist_clear;
  input wire mbt_reg_heat_init;
  input wire mbt_reg_safe_clear;
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  input wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  input wire [MBT_KV_W-1:0] mbt_reg_cfg_kv;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_max;
  input wire [31:0] mbt_reg_cfg_heat_kcool;
  input wire [15:0] mbt_reg_cfg_heat_kheat;
  input wire [5:0] mbt_reg_cfg_heat_shift;
  input wire [MBT_HEAT_W-1:0] mbt_reg_cfg_heat_init;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_slew_up;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_slew_down;
  input wire [MBT_POWER_W-1:0] mbt_reg_shd_power_cap;
  input wire [MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit;
  input wire [MBT_BUDGET_W-1:0] mbt_reg_shd_budget;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_fallback;
  input wire [MBT_HEAT_RECIP_W-1:0] mbt_reg_drv_heat_recip;
  input wire mbt_ing_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_ing_rec;
  input wire mbt_ing_skip_end;
  input wire mbt_ing_busy;
  input wire [MBT_CAUSE_W-1:0] mbt_glk_cause;
  input wire mbt_mod_rec_valid;
  input wire mbt_lim_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_lim_rec;
  output wire mbt_chk_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_chk_rec;
  output wire mbt_chk_fin_valid;
  output wire [MBT_MA_W-1:0] mbt_chk_fin_ma;
  output wire mbt_chk_safe;
  output wire [MBT_MA_W-1:0] mbt_chk_fallback;
  output wire [MBT_CAUSE_W-1:0] mbt_chk_cause;
  output wire mbt_chk_view_timeout;
  output wire [MBT_HEAT_W-1:0] mbt_chk_heat;
  output wire mbt_chk_evt_valid;
  output wire [MBT_EVT_CODE_W-1:0] mbt_chk_evt_code;
  output wire [MBT_SEQ_W-1:0] mbt_chk_evt_seq;
  output wire [MBT_EVT_DATA_W-1:0] mbt_chk_evt_data;

  // Records MBT_CHK_II cycles apart or more leave MBT_CHK_LAT cycles later
  // with their sequence number (lat:unit_latency:chk), and the final
  // setpoint leaves with the record (lat:heat_latency:heat)
  wire [MBT_REC_W-1:0] rec_free;
  wire [MBT_SEQ_W-1:0] out_seq;
  reg  [MBT_REC_W-1:0] rec_out;

  fixed_latency #(
      .LAT(MBT_CHK_LAT),
      .GAP(MBT_CHK_II)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_lim_rec_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   (mbt_lim_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
      .out_valid(mbt_chk_rec_valid),
      .out_kind (),
      .out_seq  (out_seq)
  );

  always @(*) begin
    rec_out = rec_free;
    rec_out[MBT_REC_SEQ_LSB+:MBT_SEQ_W] = out_seq;
  end

  assign mbt_chk_rec = rec_out;

  assign mbt_chk_fin_valid = mbt_chk_rec_valid;

  // ==========================================================================
  // Heat update
  // ==========================================================================
  // The heat port carries a record's heat MBT_STAT_HEAT_TAP cycles after
  // the record leaves, the tap at which the register unit reads it
  // (lat:heat_latency:heat)
  wire                 heat_valid;
  wire [MBT_SEQ_W-1:0] heat_seq;

  fixed_latency #(
      .LAT(MBT_STAT_HEAT_TAP),
      .GAP(1)
  ) u_heat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_chk_rec_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   (out_seq),
      .out_valid(heat_valid),
      .out_kind (),
      .out_seq  (heat_seq)
  );

endmodule
