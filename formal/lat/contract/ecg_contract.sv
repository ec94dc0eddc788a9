// ============================================================================
// ecg_contract.sv : ECG gating unit, free outputs for the top proof
// ============================================================================

module mbt_ecg (
    clk,
    rst_n,
    mbt_ecg_trigger,
    mbt_reg_cfg_ecg_enable,
    mbt_reg_cfg_ecg_mcode,
    mbt_reg_cfg_ecg_tol,
    mbt_reg_cfg_ecg_refract,
    mbt_reg_cfg_ecg_loss,
    mbt_reg_cfg_lookahead,
    mbt_reg_cfg_view_period,
    mbt_reg_cfg_load,
    mbt_reg_shd_ecg_gate,
    mbt_reg_shd_ecg_start,
    mbt_reg_shd_ecg_end,
    mbt_reg_shd_ecg_ramp,
    mbt_reg_shd_ecg_floor,
    mbt_reg_drv_ecg_slope,
    mbt_ang_rec_valid,
    mbt_ang_rec,
    mbt_fit_rec_valid,
    mbt_ecg_weight,
    mbt_ecg_rec_valid,
    mbt_ecg_rec_phase,
    mbt_ecg_rec_weight,
    mbt_ecg_rec_gated,
    mbt_ecg_state,
    mbt_ecg_set_valid,
    mbt_ecg_hist_count,
    mbt_ecg_last_rr,
    mbt_ecg_mean,
    mbt_ecg_r_count,
    mbt_ecg_r_accepted,
    mbt_ecg_edge_ignored,
    mbt_ecg_suspend,
    mbt_ecg_evt_valid,
    mbt_ecg_evt_code,
    mbt_ecg_evt_data
);

  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire mbt_ecg_trigger;
  input wire mbt_reg_cfg_ecg_enable;
  input wire [MBT_ECG_MCODE_W-1:0] mbt_reg_cfg_ecg_mcode;
  input wire [MBT_ECG_TOL_W-1:0] mbt_reg_cfg_ecg_tol;
  input wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract;
  input wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss;
  input wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  input wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  input wire mbt_reg_cfg_load;
  input wire mbt_reg_shd_ecg_gate;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_start;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_end;
  input wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_ramp;
  input wire [MBT_Q15_W-1:0] mbt_reg_shd_ecg_floor;
  input wire [MBT_ECG_SLOPE_W-1:0] mbt_reg_drv_ecg_slope;
  input wire mbt_ang_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_ang_rec;
  input wire mbt_fit_rec_valid;
  output wire [MBT_Q15_W-1:0] mbt_ecg_weight;
  output wire mbt_ecg_rec_valid;
  output wire [MBT_PHASE_W-1:0] mbt_ecg_rec_phase;
  output wire [MBT_Q15_W-1:0] mbt_ecg_rec_weight;
  output wire mbt_ecg_rec_gated;
  output wire [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  output wire mbt_ecg_set_valid;
  output wire [MBT_ECG_COUNT_W-1:0] mbt_ecg_hist_count;
  output wire [MBT_ECG_TIME_W-1:0] mbt_ecg_last_rr;
  output wire [MBT_ECG_TIME_W-1:0] mbt_ecg_mean;
  output wire [MBT_ECG_TIME_W-1:0] mbt_ecg_r_count;
  output wire mbt_ecg_r_accepted;
  output wire mbt_ecg_edge_ignored;
  output wire mbt_ecg_suspend;
  output wire mbt_ecg_evt_valid;
  output wire [MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  output wire [MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;

  // Every output is free. The weight joins the record at the input of
  // modulation and enters no latency.

endmodule
