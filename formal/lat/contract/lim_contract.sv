// ============================================================================
// lim_contract.sv : limiter latency contract for the top proof
// ============================================================================

module mbt_lim (
    clk,
    rst_n,
    mbt_reg_enable,
    mbt_reg_cfg_load,
    mbt_reg_hist_clear,
    mbt_reg_heat_init,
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
    mbt_reg_shd_heat_limit,
    mbt_reg_shd_budget,
    mbt_reg_shd_fallback,
    mbt_reg_drv_pcap_ma,
    mbt_reg_drv_heat_recip,
    mbt_chk_safe,
    mbt_chk_fin_valid,
    mbt_chk_fin_ma,
    mbt_mod_rec_valid,
    mbt_mod_rec,
    mbt_lim_rec_valid,
    mbt_lim_rec,
    mbt_lim_heat,
    mbt_lim_evt_valid,
    mbt_lim_evt_code,
    mbt_lim_evt_seq,
    mbt_lim_evt_data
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
  input wire [MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit;
  input wire [MBT_BUDGET_W-1:0] mbt_reg_shd_budget;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_fallback;
  input wire [MBT_MA_W-1:0] mbt_reg_drv_pcap_ma;
  input wire [MBT_HEAT_RECIP_W-1:0] mbt_reg_drv_heat_recip;
  input wire mbt_chk_safe;
  input wire mbt_chk_fin_valid;
  input wire [MBT_MA_W-1:0] mbt_chk_fin_ma;
  input wire mbt_mod_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_mod_rec;
  output wire mbt_lim_rec_valid;
  output wire [MBT_REC_W-1:0] mbt_lim_rec;
  output wire [MBT_HEAT_W-1:0] mbt_lim_heat;
  output wire mbt_lim_evt_valid;
  output wire [MBT_EVT_CODE_W-1:0] mbt_lim_evt_code;
  output wire [MBT_SEQ_W-1:0] mbt_lim_evt_seq;
  output wire [MBT_EVT_DATA_W-1:0] mbt_lim_evt_data;

  // Records MBT_LIM_II cycles apart or more leave MBT_LIM_LAT cycles later
  // with their sequence number (lat:unit_latency:lim)
  wire [MBT_REC_W-1:0] rec_free;
  wire [MBT_SEQ_W-1:0] out_seq;
  reg  [MBT_REC_W-1:0] rec_out;

  fixed_latency #(
      .LAT(MBT_LIM_LAT),
      .GAP(MBT_LIM_II)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_mod_rec_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   (mbt_mod_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W]),
      .out_valid(mbt_lim_rec_valid),
      .out_kind (),
      .out_seq  (out_seq)
  );

  always @(*) begin
    rec_out = rec_free;
    rec_out[MBT_REC_SEQ_LSB+:MBT_SEQ_W] = out_seq;
  end

  assign mbt_lim_rec = rec_out;

  // ==========================================================================
  // Heat update
  // ==========================================================================
  // The heat port carries a record's heat MBT_STAT_HEAT_TAP cycles after
  // the checker's final setpoint, the tap at which the register unit reads
  // it (lat:heat_latency:heat). The pair must be connected as in that
  // proof, which the top harness asserts.
  wire heat_valid;

  fixed_latency #(
      .LAT(MBT_STAT_HEAT_TAP),
      .GAP(1)
  ) u_heat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mbt_chk_fin_valid),
      .in_kind  (MBT_KIND_CLOSE),
      .in_seq   ({MBT_SEQ_W{1'b0}}),
      .out_valid(heat_valid),
      .out_kind (),
      .out_seq  ()
  );

  // The heat proof holds with no heat load and k_cool unchanged while a
  // record is in the limiter or the checker, which the register unit keeps
  localparam PATH_LAT = MBT_LIM_LAT + MBT_CHK_LAT + MBT_STAT_HEAT_TAP - 1;

  reg  [PATH_LAT:1] flight;
  reg  [      31:0] kcool_seen;
  wire              in_flight = mbt_mod_rec_valid || (|flight);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight     <= {PATH_LAT{1'b0}};
      kcool_seen <= 32'd0;
    end else begin
      flight     <= {flight[PATH_LAT-1:1], mbt_mod_rec_valid};
      kcool_seen <= mbt_reg_cfg_heat_kcool;
    end
  end

  always @(*) begin
    if (in_flight) assume (!mbt_reg_heat_init);
    if (rst_n && in_flight) assume (mbt_reg_cfg_heat_kcool == kcool_seen);
  end

endmodule
