// ============================================================================
// reg_contract.sv : register unit, free outputs for the top proof
// ============================================================================

module mbt_reg #(
    parameter ORGAN_WINDOW_ON = 1,
    parameter ZREF_ON = 1,
    parameter OPPOSITE_ON = 1,
    parameter BEAM_HARDENING_ON = 1,
    parameter READBACK_ON = 1,
    parameter ECG_ON = 1
) (
    clk,
    rst_n,
    mbt_psel,
    mbt_penable,
    mbt_pwrite,
    mbt_paddr,
    mbt_pwdata,
    mbt_pstrb,
    mbt_pprot,
    mbt_prdata,
    mbt_pready,
    mbt_pslverr,
    mbt_irq,
    mbt_reg_cfg_nch,
    mbt_reg_cfg_nrg,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_lookahead,
    mbt_reg_cfg_helical,
    mbt_reg_cfg_lead_last,
    mbt_reg_cfg_kv,
    mbt_reg_cfg_ma_min,
    mbt_reg_cfg_ma_max,
    mbt_reg_cfg_bhc_c1,
    mbt_reg_cfg_bhc_c2,
    mbt_reg_cfg_bhc_c3,
    mbt_reg_cfg_heat_kcool,
    mbt_reg_cfg_heat_kheat,
    mbt_reg_cfg_heat_shift,
    mbt_reg_cfg_heat_init,
    mbt_reg_cfg_ack_deadline,
    mbt_reg_cfg_loop_latency,
    mbt_reg_cfg_view_period,
    mbt_reg_cfg_fit_det_floor,
    mbt_reg_cfg_ecg_enable,
    mbt_reg_cfg_ecg_mcode,
    mbt_reg_cfg_ecg_tol,
    mbt_reg_cfg_ecg_refract,
    mbt_reg_cfg_ecg_loss,
    mbt_reg_shd_ma_ref,
    mbt_reg_shd_gamma,
    mbt_reg_shd_p_ref,
    mbt_reg_shd_blend,
    mbt_reg_shd_organ_start,
    mbt_reg_shd_organ_width,
    mbt_reg_shd_organ_ramp,
    mbt_reg_shd_organ_floor,
    mbt_reg_shd_z_origin,
    mbt_reg_shd_z_scale,
    mbt_reg_shd_slew_up,
    mbt_reg_shd_slew_down,
    mbt_reg_shd_power_cap,
    mbt_reg_shd_heat_limit,
    mbt_reg_shd_budget,
    mbt_reg_shd_fallback,
    mbt_reg_shd_rb_tol,
    mbt_reg_shd_rb_count,
    mbt_reg_shd_opp_weight,
    mbt_reg_shd_ecg_gate,
    mbt_reg_shd_ecg_start,
    mbt_reg_shd_ecg_end,
    mbt_reg_shd_ecg_ramp,
    mbt_reg_shd_ecg_floor,
    mbt_reg_drv_pcap_ma,
    mbt_reg_drv_heat_recip,
    mbt_reg_drv_nom_incr,
    mbt_reg_drv_window,
    mbt_reg_drv_ecg_slope,
    mbt_reg_enable,
    mbt_reg_cfg_load,
    mbt_reg_commit_armed,
    mbt_reg_hist_clear,
    mbt_reg_heat_init,
    mbt_reg_safe_clear,
    mbt_reg_gtab_req,
    mbt_reg_gtab_we,
    mbt_reg_gtab_addr,
    mbt_reg_gtab_wdata,
    mbt_ing_gtab_rdata,
    mbt_reg_ztab_req,
    mbt_reg_ztab_we,
    mbt_reg_ztab_addr,
    mbt_reg_ztab_wdata,
    mbt_zrf_ztab_rdata,
    mbt_ing_busy,
    mbt_ing_seq_next,
    mbt_glk_seq_next,
    mbt_ang_commit_slot,
    mbt_glk_commit_done,
    mbt_lim_heat,
    mbt_chk_heat,
    mbt_chk_safe,
    mbt_chk_cause,
    mbt_chk_rec_valid,
    mbt_chk_rec,
    mbt_glk_frame_new_offer,
    mbt_glk_resend_offer,
    mbt_cmd_tready,
    mbt_glk_ack_late,
    mbt_glk_ack_unknown,
    mbt_glk_rb_mismatch,
    mbt_ing_evt_valid,
    mbt_ing_evt_code,
    mbt_ing_evt_seq,
    mbt_ing_evt_data,
    mbt_lim_evt_valid,
    mbt_lim_evt_code,
    mbt_lim_evt_seq,
    mbt_lim_evt_data,
    mbt_chk_evt_valid,
    mbt_chk_evt_code,
    mbt_chk_evt_seq,
    mbt_chk_evt_data,
    mbt_glk_evt_valid,
    mbt_glk_evt_code,
    mbt_glk_evt_seq,
    mbt_glk_evt_data,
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
  `include "mbt_reg_defs.vh"
  `include "mbt_ecg_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire mbt_psel;
  input wire mbt_penable;
  input wire mbt_pwrite;
  input wire [MBT_REG_AW-1:0] mbt_paddr;
  input wire [31:0] mbt_pwdata;
  input wire [3:0] mbt_pstrb;
  input wire [2:0] mbt_pprot;
  output wire [31:0] mbt_prdata;
  output wire mbt_pready;
  output wire mbt_pslverr;
  output wire mbt_irq;
  output wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  output wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  output wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  output wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  output wire mbt_reg_cfg_helical;
  output wire mbt_reg_cfg_lead_last;
  output wire [MBT_KV_W-1:0] mbt_reg_cfg_kv;
  output wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  output wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_max;
  output wire [15:0] mbt_reg_cfg_bhc_c1;
  output wire [15:0] mbt_reg_cfg_bhc_c2;
  output wire [15:0] mbt_reg_cfg_bhc_c3;
  output wire [31:0] mbt_reg_cfg_heat_kcool;
  output wire [15:0] mbt_reg_cfg_heat_kheat;
  output wire [5:0] mbt_reg_cfg_heat_shift;
  output wire [MBT_HEAT_W-1:0] mbt_reg_cfg_heat_init;
  output wire [MBT_DEADLINE_W-1:0] mbt_reg_cfg_ack_deadline;
  output wire [MBT_LOOP_LAT_W-1:0] mbt_reg_cfg_loop_latency;
  output wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  output wire [31:0] mbt_reg_cfg_fit_det_floor;
  output wire mbt_reg_cfg_ecg_enable;
  output wire [MBT_ECG_MCODE_W-1:0] mbt_reg_cfg_ecg_mcode;
  output wire [MBT_ECG_TOL_W-1:0] mbt_reg_cfg_ecg_tol;
  output wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract;
  output wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_ma_ref;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_gamma;
  output wire [MBT_P_W-1:0] mbt_reg_shd_p_ref;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_blend;
  output wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_start;
  output wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_width;
  output wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_ramp;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_organ_floor;
  output wire [MBT_COUCH_W-1:0] mbt_reg_shd_z_origin;
  output wire [31:0] mbt_reg_shd_z_scale;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_slew_up;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_slew_down;
  output wire [MBT_POWER_W-1:0] mbt_reg_shd_power_cap;
  output wire [MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit;
  output wire [MBT_BUDGET_W-1:0] mbt_reg_shd_budget;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_fallback;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_rb_tol;
  output wire [7:0] mbt_reg_shd_rb_count;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_opp_weight;
  output wire mbt_reg_shd_ecg_gate;
  output wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_start;
  output wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_end;
  output wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_ramp;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_ecg_floor;
  output wire [MBT_MA_W-1:0] mbt_reg_drv_pcap_ma;
  output wire [MBT_HEAT_RECIP_W-1:0] mbt_reg_drv_heat_recip;
  output wire [MBT_INCR_W-1:0] mbt_reg_drv_nom_incr;
  output wire [MBT_WINDOW_W-1:0] mbt_reg_drv_window;
  output wire [MBT_ECG_SLOPE_W-1:0] mbt_reg_drv_ecg_slope;
  output wire mbt_reg_enable;
  output wire mbt_reg_cfg_load;
  output wire mbt_reg_commit_armed;
  output wire mbt_reg_hist_clear;
  output wire mbt_reg_heat_init;
  output wire mbt_reg_safe_clear;
  output wire mbt_reg_gtab_req;
  output wire mbt_reg_gtab_we;
  output wire [MBT_GTAB_AW-1:0] mbt_reg_gtab_addr;
  output wire [MBT_GTAB_W-1:0] mbt_reg_gtab_wdata;
  input wire [MBT_GTAB_W-1:0] mbt_ing_gtab_rdata;
  output wire mbt_reg_ztab_req;
  output wire mbt_reg_ztab_we;
  output wire [MBT_ZTAB_AW-1:0] mbt_reg_ztab_addr;
  output wire [MBT_ZTAB_W-1:0] mbt_reg_ztab_wdata;
  input wire [MBT_ZTAB_W-1:0] mbt_zrf_ztab_rdata;
  input wire mbt_ing_busy;
  input wire [MBT_SEQ_W-1:0] mbt_ing_seq_next;
  input wire [MBT_SEQ_W-1:0] mbt_glk_seq_next;
  input wire mbt_ang_commit_slot;
  input wire mbt_glk_commit_done;
  input wire [MBT_HEAT_W-1:0] mbt_lim_heat;
  input wire [MBT_HEAT_W-1:0] mbt_chk_heat;
  input wire mbt_chk_safe;
  input wire [MBT_CAUSE_W-1:0] mbt_chk_cause;
  input wire mbt_chk_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_chk_rec;
  input wire mbt_glk_frame_new_offer;
  input wire mbt_glk_resend_offer;
  input wire mbt_cmd_tready;
  input wire mbt_glk_ack_late;
  input wire mbt_glk_ack_unknown;
  input wire mbt_glk_rb_mismatch;
  input wire mbt_ing_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_ing_evt_code;
  input wire [MBT_SEQ_W-1:0] mbt_ing_evt_seq;
  input wire [MBT_EVT_DATA_W-1:0] mbt_ing_evt_data;
  input wire mbt_lim_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_lim_evt_code;
  input wire [MBT_SEQ_W-1:0] mbt_lim_evt_seq;
  input wire [MBT_EVT_DATA_W-1:0] mbt_lim_evt_data;
  input wire mbt_chk_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_chk_evt_code;
  input wire [MBT_SEQ_W-1:0] mbt_chk_evt_seq;
  input wire [MBT_EVT_DATA_W-1:0] mbt_chk_evt_data;
  input wire mbt_glk_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_glk_evt_code;
  input wire [MBT_SEQ_W-1:0] mbt_glk_evt_seq;
  input wire [MBT_EVT_DATA_W-1:0] mbt_glk_evt_data;
  input wire [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  input wire mbt_ecg_set_valid;
  input wire [MBT_ECG_COUNT_W-1:0] mbt_ecg_hist_count;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_last_rr;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_mean;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_r_count;
  input wire mbt_ecg_r_accepted;
  input wire mbt_ecg_edge_ignored;
  input wire mbt_ecg_suspend;
  input wire mbt_ecg_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  input wire [MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;

  // Every output is free. The conditions that the unit proofs place on
  // configuration are assumed where each unit is modelled.

endmodule
