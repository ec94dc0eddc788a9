// ============================================================================
// mbt_reg.v : register unit, register file and unit wiring
// ============================================================================

module mbt_reg (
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

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter ORGAN_WINDOW_ON = 1;
  parameter ZREF_ON = 1;
  parameter OPPOSITE_ON = 1;
  parameter BEAM_HARDENING_ON = 1;
  parameter READBACK_ON = 1;
  parameter ECG_ON = 1;

  input wire clk;
  input wire rst_n;

  // APB4
  input wire mbt_psel;
  input wire mbt_penable;
  input wire mbt_pwrite;
  input wire [MBT_REG_AW-1:0] mbt_paddr;
  input wire [31:0] mbt_pwdata;
  input wire [3:0] mbt_pstrb;
  // PPROT carries no meaning for this completer
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] mbt_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [31:0] mbt_prdata;
  output wire mbt_pready;
  output wire mbt_pslverr;
  output wire mbt_irq;

  // static set
  output wire [MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  output wire [MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  output wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  output wire [MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  output wire mbt_reg_cfg_helical;
  output wire mbt_reg_cfg_lead_last;
  output wire [MBT_KV_W-1:0] mbt_reg_cfg_kv;
  output wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  output wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_max;
  output wire [MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c1;
  output wire [MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c2;
  output wire [MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c3;
  output wire [MBT_KCOOL_W-1:0] mbt_reg_cfg_heat_kcool;
  output wire [MBT_KHEAT_W-1:0] mbt_reg_cfg_heat_kheat;
  output wire [MBT_HEAT_SHIFT_W-1:0] mbt_reg_cfg_heat_shift;
  output wire [MBT_HEAT_W-1:0] mbt_reg_cfg_heat_init;
  output wire [MBT_DEADLINE_W-1:0] mbt_reg_cfg_ack_deadline;
  output wire [MBT_LOOP_LAT_W-1:0] mbt_reg_cfg_loop_latency;
  output wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  output wire [MBT_DET_FLOOR_W-1:0] mbt_reg_cfg_fit_det_floor;
  output wire mbt_reg_cfg_ecg_enable;
  output wire [MBT_ECG_MCODE_W-1:0] mbt_reg_cfg_ecg_mcode;
  output wire [MBT_ECG_TOL_W-1:0] mbt_reg_cfg_ecg_tol;
  output wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract;
  output wire [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss;

  // shadow set
  output wire [MBT_MA_W-1:0] mbt_reg_shd_ma_ref;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_gamma;
  output wire [MBT_P_W-1:0] mbt_reg_shd_p_ref;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_blend;
  output wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_start;
  output wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_width;
  output wire [MBT_ANGLE_W-1:0] mbt_reg_shd_organ_ramp;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_organ_floor;
  output wire [MBT_COUCH_W-1:0] mbt_reg_shd_z_origin;
  output wire [MBT_Z_SCALE_W-1:0] mbt_reg_shd_z_scale;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_slew_up;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_slew_down;
  output wire [MBT_POWER_W-1:0] mbt_reg_shd_power_cap;
  output wire [MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit;
  output wire [MBT_BUDGET_W-1:0] mbt_reg_shd_budget;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_fallback;
  output wire [MBT_MA_W-1:0] mbt_reg_shd_rb_tol;
  output wire [MBT_RB_COUNT_W-1:0] mbt_reg_shd_rb_count;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_opp_weight;
  output wire mbt_reg_shd_ecg_gate;
  output wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_start;
  output wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_end;
  output wire [MBT_PHASE_W-1:0] mbt_reg_shd_ecg_ramp;
  output wire [MBT_Q15_W-1:0] mbt_reg_shd_ecg_floor;

  // derived constants
  output wire [MBT_MA_W-1:0] mbt_reg_drv_pcap_ma;
  output wire [MBT_HEAT_RECIP_W-1:0] mbt_reg_drv_heat_recip;
  output wire [MBT_INCR_W-1:0] mbt_reg_drv_nom_incr;
  output wire [MBT_WINDOW_W-1:0] mbt_reg_drv_window;
  output wire [MBT_ECG_SLOPE_W-1:0] mbt_reg_drv_ecg_slope;

  // control
  output wire mbt_reg_enable;
  output wire mbt_reg_cfg_load;
  output wire mbt_reg_commit_armed;
  output wire mbt_reg_hist_clear;
  output wire mbt_reg_heat_init;
  output wire mbt_reg_safe_clear;

  // tables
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

  // block state
  input wire mbt_ing_busy;
  input wire [MBT_SEQ_W-1:0] mbt_ing_seq_next;
  input wire [MBT_SEQ_W-1:0] mbt_glk_seq_next;
  input wire mbt_ang_commit_slot;
  input wire mbt_glk_commit_done;
  input wire [MBT_HEAT_W-1:0] mbt_lim_heat;
  input wire [MBT_HEAT_W-1:0] mbt_chk_heat;
  input wire mbt_chk_safe;
  input wire [MBT_CAUSE_W-1:0] mbt_chk_cause;

  // statistics facts
  input wire mbt_chk_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_chk_rec;
  input wire mbt_glk_frame_new_offer;
  input wire mbt_glk_resend_offer;
  input wire mbt_cmd_tready;
  input wire mbt_glk_ack_late;
  input wire mbt_glk_ack_unknown;
  input wire mbt_glk_rb_mismatch;

  // events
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

  // ECG gating
  input wire [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  input wire mbt_ecg_set_valid;
  input wire [MBT_ECG_COUNT_W-1:0] mbt_ecg_hist_count;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_last_rr;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_mean;
  input wire [MBT_WORD_W-1:0] mbt_ecg_r_count;
  input wire mbt_ecg_r_accepted;
  input wire mbt_ecg_edge_ignored;
  input wire mbt_ecg_suspend;
  input wire mbt_ecg_evt_valid;
  input wire [MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  input wire [MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;

  localparam [0:0] ORGAN_EN = (ORGAN_WINDOW_ON != 0);
  localparam [0:0] ZREF_EN = (ZREF_ON != 0);
  localparam [0:0] OPP_EN = (OPPOSITE_ON != 0);
  localparam [0:0] BHC_EN = (BEAM_HARDENING_ON != 0);
  localparam [0:0] RB_EN = (READBACK_ON != 0);
  localparam [0:0] ECG_EN = (ECG_ON != 0);

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  wire                          mbt_reg_we;
  wire [      MBT_REG_WA_W-1:0] mbt_reg_waddr;
  wire [        MBT_WORD_W-1:0] mbt_reg_wdata;
  wire [         MBT_CMD_W-1:0] mbt_reg_cmd;
  reg  [        MBT_WORD_W-1:0] mbt_reg_rdata;

  wire                          mbt_reg_enabled;
  wire                          mbt_reg_armed;
  wire                          mbt_reg_attached;
  wire                          mbt_reg_commit_attach;
  wire                          mbt_reg_frame_new;
  wire                          mbt_reg_frame_resend;
  wire                          mbt_reg_drained;
  wire                          mbt_reg_not_drained;

  wire                          mbt_reg_val_busy;
  wire                          mbt_reg_val_done;
  wire                          mbt_reg_val_pass;
  wire [         MBT_REF_W-1:0] mbt_reg_val_reasons;
  wire                          mbt_reg_val_clear;
  wire                          mbt_reg_val_heat_over;
  wire                          mbt_reg_val_start;
  wire                          mbt_reg_val_commit;
  wire                          mbt_reg_val_abort;
  wire [         MBT_VR_DONE:0] mbt_reg_val_result;

  wire                          mbt_reg_first;
  wire                          mbt_reg_hist_kept;
  wire [      MBT_BUDGET_W-1:0] mbt_reg_hist_budget;
  wire [        MBT_HEAT_W-1:0] mbt_reg_limit_in_force;
  wire [      MBT_NVIEWS_W-1:0] mbt_reg_last_nviews;
  wire [          MBT_KV_W-1:0] mbt_reg_last_kv;
  wire [          MBT_MA_W-1:0] mbt_reg_last_min;
  wire [          MBT_MA_W-1:0] mbt_reg_last_max;

  wire [         MBT_INT_W-1:0] mbt_reg_int_status;
  wire [         MBT_INT_W-1:0] mbt_reg_int_enable;
  wire [        MBT_WORD_W-1:0] mbt_reg_commit_count;

  wire                          mbt_reg_evt_pop;
  wire                          mbt_reg_evt_empty;
  wire [MBT_EVT_FIFO_CNT_W-1:0] mbt_reg_evt_count;
  wire [    MBT_EVT_CODE_W-1:0] mbt_reg_evt_head_code;
  wire [         MBT_SEQ_W-1:0] mbt_reg_evt_head_seq;
  wire [    MBT_EVT_DATA_W-1:0] mbt_reg_evt_head_data;
  wire [        MBT_WORD_W-1:0] mbt_reg_evt_drops;
  wire                          mbt_reg_evt_dropped;
  wire                          mbt_reg_evt_drops_clear;
  wire                          mbt_reg_apb_evt_push;
  wire [    MBT_EVT_DATA_W-1:0] mbt_reg_apb_evt_data;
  wire                          mbt_reg_apb_evt_free;
  wire                          mbt_reg_val_evt_push;
  wire [    MBT_EVT_CODE_W-1:0] mbt_reg_val_evt_code;
  wire [    MBT_EVT_DATA_W-1:0] mbt_reg_val_evt_data;
  wire                          mbt_reg_val_evt_free;
  wire                          mbt_reg_done_evt_push;
  wire [    MBT_EVT_DATA_W-1:0] mbt_reg_done_evt_data;

  wire                          mbt_reg_enable_pass;
  wire                          mbt_reg_safe_rise;
  wire                          mbt_reg_stat_close;
  wire [    MBT_EVT_DATA_W-1:0] mbt_reg_stat_evt_data;
  wire [        MBT_WORD_W-1:0] mbt_reg_stat_rdata;

  // ==========================================================================
  // Drain
  // ==========================================================================
  // Limiter and checker read static fields for the history update of a
  // record for a few cycles after it reaches the link, so the drain waits
  // until that update has finished.
  localparam [MBT_REG_DRAIN_QUIET_W-1:0] DRAIN_QUIET = MBT_REG_DRAIN_QUIET;

  reg [MBT_REG_DRAIN_QUIET_W-1:0] mbt_reg_since_link;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_since_link <= DRAIN_QUIET;
    end else if (mbt_chk_rec_valid) begin
      mbt_reg_since_link <= {{(MBT_REG_DRAIN_QUIET_W - 1) {1'b0}}, 1'b1};
    end else if (mbt_reg_since_link != DRAIN_QUIET) begin
      mbt_reg_since_link <= mbt_reg_since_link + 1'b1;
    end
  end

  assign mbt_reg_drained = !mbt_ing_busy && (mbt_ing_seq_next == mbt_glk_seq_next) && !mbt_chk_rec_valid &&
      (mbt_reg_since_link == DRAIN_QUIET);
  assign mbt_reg_not_drained = !mbt_reg_drained || mbt_reg_attached;

  // ==========================================================================
  // Register file
  // ==========================================================================
  reg     [       MBT_NCH_W-1:0] mbt_reg_cfg_nch_q;
  reg     [       MBT_NRG_W-1:0] mbt_reg_cfg_nrg_q;
  reg     [    MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews_q;
  reg     [ MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead_q;
  reg                            mbt_reg_cfg_helical_q;
  reg                            mbt_reg_cfg_lead_last_q;
  reg     [    MBT_KV_SEL_W-1:0] mbt_reg_cfg_kv_sel_q;
  reg     [        MBT_KV_W-1:0] mbt_reg_cfg_kv_tab_q        [0:MBT_KV_ENTRIES-1];
  reg     [        MBT_MA_W-1:0] mbt_reg_cfg_kv_min_tab_q    [0:MBT_KV_ENTRIES-1];
  reg     [        MBT_MA_W-1:0] mbt_reg_cfg_kv_max_tab_q    [0:MBT_KV_ENTRIES-1];
  reg     [     MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c1_q;
  reg     [     MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c2_q;
  reg     [     MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c3_q;
  reg     [     MBT_KCOOL_W-1:0] mbt_reg_cfg_heat_kcool_q;
  reg     [     MBT_KHEAT_W-1:0] mbt_reg_cfg_heat_kheat_q;
  reg     [MBT_HEAT_SHIFT_W-1:0] mbt_reg_cfg_heat_shift_q;
  reg     [      MBT_HEAT_W-1:0] mbt_reg_cfg_heat_init_q;
  reg     [  MBT_DEADLINE_W-1:0] mbt_reg_cfg_ack_deadline_q;
  reg     [  MBT_LOOP_LAT_W-1:0] mbt_reg_cfg_loop_latency_q;
  reg     [    MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period_q;
  reg     [ MBT_DET_FLOOR_W-1:0] mbt_reg_cfg_fit_det_floor_q;

  reg     [        MBT_MA_W-1:0] mbt_reg_shd_ma_ref_q;
  reg     [       MBT_Q15_W-1:0] mbt_reg_shd_gamma_q;
  reg     [         MBT_P_W-1:0] mbt_reg_shd_p_ref_q;
  reg     [       MBT_Q15_W-1:0] mbt_reg_shd_blend_q;
  reg     [     MBT_ANGLE_W-1:0] mbt_reg_shd_organ_start_q;
  reg     [     MBT_ANGLE_W-1:0] mbt_reg_shd_organ_width_q;
  reg     [     MBT_ANGLE_W-1:0] mbt_reg_shd_organ_ramp_q;
  reg     [       MBT_Q15_W-1:0] mbt_reg_shd_organ_floor_q;
  reg     [     MBT_COUCH_W-1:0] mbt_reg_shd_z_origin_q;
  reg     [   MBT_Z_SCALE_W-1:0] mbt_reg_shd_z_scale_q;
  reg     [        MBT_MA_W-1:0] mbt_reg_shd_slew_up_q;
  reg     [        MBT_MA_W-1:0] mbt_reg_shd_slew_down_q;
  reg     [     MBT_POWER_W-1:0] mbt_reg_shd_power_cap_q;
  reg     [      MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit_q;
  reg     [    MBT_BUDGET_W-1:0] mbt_reg_shd_budget_q;
  reg     [        MBT_MA_W-1:0] mbt_reg_shd_fallback_q;
  reg     [        MBT_MA_W-1:0] mbt_reg_shd_rb_tol_q;
  reg     [  MBT_RB_COUNT_W-1:0] mbt_reg_shd_rb_count_q;
  reg     [       MBT_Q15_W-1:0] mbt_reg_shd_opp_weight_q;

  reg                            mbt_reg_cfg_ecg_enable_q;
  reg     [ MBT_ECG_MCODE_W-1:0] mbt_reg_cfg_ecg_mcode_q;
  reg     [   MBT_ECG_TOL_W-1:0] mbt_reg_cfg_ecg_tol_q;
  reg     [  MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract_q;
  reg     [  MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss_q;
  reg                            mbt_reg_shd_ecg_gate_q;
  reg     [     MBT_PHASE_W-1:0] mbt_reg_shd_ecg_start_q;
  reg     [     MBT_PHASE_W-1:0] mbt_reg_shd_ecg_end_q;
  reg     [     MBT_PHASE_W-1:0] mbt_reg_shd_ecg_ramp_q;
  reg     [       MBT_Q15_W-1:0] mbt_reg_shd_ecg_floor_q;

  integer                        e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_cfg_nch_q       <= {MBT_NCH_W{1'b0}};
      mbt_reg_cfg_nrg_q       <= {MBT_NRG_W{1'b0}};
      mbt_reg_cfg_nviews_q    <= {MBT_NVIEWS_W{1'b0}};
      mbt_reg_cfg_lookahead_q <= {MBT_LOOKAHEAD_W{1'b0}};
      mbt_reg_cfg_helical_q   <= 1'b0;
      mbt_reg_cfg_lead_last_q <= 1'b0;
      mbt_reg_cfg_kv_sel_q    <= {MBT_KV_SEL_W{1'b0}};
      for (e = 0; e < MBT_KV_ENTRIES; e = e + 1) begin
        mbt_reg_cfg_kv_tab_q[e]     <= {MBT_KV_W{1'b0}};
        mbt_reg_cfg_kv_min_tab_q[e] <= {MBT_MA_W{1'b0}};
        mbt_reg_cfg_kv_max_tab_q[e] <= {MBT_MA_W{1'b0}};
      end
      mbt_reg_cfg_bhc_c1_q        <= 16'd0;
      mbt_reg_cfg_bhc_c2_q        <= 16'd0;
      mbt_reg_cfg_bhc_c3_q        <= 16'd0;
      mbt_reg_cfg_heat_kcool_q    <= 32'd0;
      mbt_reg_cfg_heat_kheat_q    <= 16'd0;
      mbt_reg_cfg_heat_shift_q    <= 6'd0;
      mbt_reg_cfg_heat_init_q     <= {MBT_HEAT_W{1'b0}};
      mbt_reg_cfg_ack_deadline_q  <= {MBT_DEADLINE_W{1'b0}};
      mbt_reg_cfg_loop_latency_q  <= {MBT_LOOP_LAT_W{1'b0}};
      mbt_reg_cfg_view_period_q   <= {MBT_PERIOD_W{1'b0}};
      mbt_reg_cfg_fit_det_floor_q <= 32'd0;
      mbt_reg_shd_ma_ref_q        <= {MBT_MA_W{1'b0}};
      mbt_reg_shd_gamma_q         <= {MBT_Q15_W{1'b0}};
      mbt_reg_shd_p_ref_q         <= {MBT_P_W{1'b0}};
      mbt_reg_shd_blend_q         <= {MBT_Q15_W{1'b0}};
      mbt_reg_shd_organ_start_q   <= {MBT_ANGLE_W{1'b0}};
      mbt_reg_shd_organ_width_q   <= {MBT_ANGLE_W{1'b0}};
      mbt_reg_shd_organ_ramp_q    <= {MBT_ANGLE_W{1'b0}};
      mbt_reg_shd_organ_floor_q   <= {MBT_Q15_W{1'b0}};
      mbt_reg_shd_z_origin_q      <= {MBT_COUCH_W{1'b0}};
      mbt_reg_shd_z_scale_q       <= 32'd0;
      mbt_reg_shd_slew_up_q       <= {MBT_MA_W{1'b0}};
      mbt_reg_shd_slew_down_q     <= {MBT_MA_W{1'b0}};
      mbt_reg_shd_power_cap_q     <= {MBT_POWER_W{1'b0}};
      mbt_reg_shd_heat_limit_q    <= {MBT_HEAT_W{1'b0}};
      mbt_reg_shd_budget_q        <= {MBT_BUDGET_W{1'b0}};
      mbt_reg_shd_fallback_q      <= {MBT_MA_W{1'b0}};
      mbt_reg_shd_rb_tol_q        <= {MBT_MA_W{1'b0}};
      mbt_reg_shd_rb_count_q      <= 8'd0;
      mbt_reg_shd_opp_weight_q    <= {MBT_Q15_W{1'b0}};
      mbt_reg_cfg_ecg_enable_q    <= 1'b0;
      mbt_reg_cfg_ecg_mcode_q     <= {MBT_ECG_MCODE_W{1'b0}};
      mbt_reg_cfg_ecg_tol_q       <= {MBT_ECG_TOL_W{1'b0}};
      mbt_reg_cfg_ecg_refract_q   <= {MBT_ECG_TIME_W{1'b0}};
      mbt_reg_cfg_ecg_loss_q      <= {MBT_ECG_TIME_W{1'b0}};
      mbt_reg_shd_ecg_gate_q      <= 1'b0;
      mbt_reg_shd_ecg_start_q     <= {MBT_PHASE_W{1'b0}};
      mbt_reg_shd_ecg_end_q       <= {MBT_PHASE_W{1'b0}};
      mbt_reg_shd_ecg_ramp_q      <= {MBT_PHASE_W{1'b0}};
      mbt_reg_shd_ecg_floor_q     <= {MBT_Q15_W{1'b0}};
    end else if (mbt_reg_we) begin
      case (mbt_reg_waddr)
        MBT_RA_GEOMETRY: begin
          mbt_reg_cfg_nch_q <= mbt_reg_wdata[MBT_NCH_W-1:0];
          mbt_reg_cfg_nrg_q <= mbt_reg_wdata[MBT_GEO_NRG_LSB+:MBT_NRG_W];
        end
        MBT_RA_NVIEWS: mbt_reg_cfg_nviews_q <= mbt_reg_wdata[MBT_NVIEWS_W-1:0];
        MBT_RA_LOOKAHEAD: mbt_reg_cfg_lookahead_q <= mbt_reg_wdata[MBT_LOOKAHEAD_W-1:0];
        MBT_RA_SCAN_MODE: begin
          mbt_reg_cfg_helical_q   <= mbt_reg_wdata[MBT_SCAN_HELICAL];
          mbt_reg_cfg_lead_last_q <= mbt_reg_wdata[MBT_SCAN_LEAD_LAST];
        end
        MBT_RA_KV_SEL: mbt_reg_cfg_kv_sel_q <= mbt_reg_wdata[MBT_KV_SEL_W-1:0];
        MBT_RA_KV0: mbt_reg_cfg_kv_tab_q[0] <= mbt_reg_wdata[MBT_KV_W-1:0];
        MBT_RA_KV1: mbt_reg_cfg_kv_tab_q[1] <= mbt_reg_wdata[MBT_KV_W-1:0];
        MBT_RA_KV2: mbt_reg_cfg_kv_tab_q[2] <= mbt_reg_wdata[MBT_KV_W-1:0];
        MBT_RA_KV3: mbt_reg_cfg_kv_tab_q[3] <= mbt_reg_wdata[MBT_KV_W-1:0];
        MBT_RA_KV0_LIMITS: begin
          mbt_reg_cfg_kv_min_tab_q[0] <= mbt_reg_wdata[MBT_MA_W-1:0];
          mbt_reg_cfg_kv_max_tab_q[0] <= mbt_reg_wdata[MBT_KVL_MAX_LSB+:MBT_MA_W];
        end
        MBT_RA_KV1_LIMITS: begin
          mbt_reg_cfg_kv_min_tab_q[1] <= mbt_reg_wdata[MBT_MA_W-1:0];
          mbt_reg_cfg_kv_max_tab_q[1] <= mbt_reg_wdata[MBT_KVL_MAX_LSB+:MBT_MA_W];
        end
        MBT_RA_KV2_LIMITS: begin
          mbt_reg_cfg_kv_min_tab_q[2] <= mbt_reg_wdata[MBT_MA_W-1:0];
          mbt_reg_cfg_kv_max_tab_q[2] <= mbt_reg_wdata[MBT_KVL_MAX_LSB+:MBT_MA_W];
        end
        MBT_RA_KV3_LIMITS: begin
          mbt_reg_cfg_kv_min_tab_q[3] <= mbt_reg_wdata[MBT_MA_W-1:0];
          mbt_reg_cfg_kv_max_tab_q[3] <= mbt_reg_wdata[MBT_KVL_MAX_LSB+:MBT_MA_W];
        end
        MBT_RA_BHC_C1: if (BHC_EN) mbt_reg_cfg_bhc_c1_q <= mbt_reg_wdata[15:0];
        MBT_RA_BHC_C2: if (BHC_EN) mbt_reg_cfg_bhc_c2_q <= mbt_reg_wdata[15:0];
        MBT_RA_BHC_C3: if (BHC_EN) mbt_reg_cfg_bhc_c3_q <= mbt_reg_wdata[15:0];
        MBT_RA_HEAT_KCOOL: mbt_reg_cfg_heat_kcool_q <= mbt_reg_wdata;
        MBT_RA_HEAT_KHEAT: mbt_reg_cfg_heat_kheat_q <= mbt_reg_wdata[15:0];
        MBT_RA_HEAT_SHIFT: mbt_reg_cfg_heat_shift_q <= mbt_reg_wdata[5:0];
        MBT_RA_HEAT_INIT: mbt_reg_cfg_heat_init_q <= mbt_reg_wdata;
        MBT_RA_ACK_DEADLINE: mbt_reg_cfg_ack_deadline_q <= mbt_reg_wdata[MBT_DEADLINE_W-1:0];
        MBT_RA_LOOP_LATENCY:
        if (RB_EN) mbt_reg_cfg_loop_latency_q <= mbt_reg_wdata[MBT_LOOP_LAT_W-1:0];
        MBT_RA_VIEW_PERIOD: mbt_reg_cfg_view_period_q <= mbt_reg_wdata[MBT_PERIOD_W-1:0];
        MBT_RA_FIT_DET_FLOOR: mbt_reg_cfg_fit_det_floor_q <= mbt_reg_wdata;
        MBT_RA_MA_REF: mbt_reg_shd_ma_ref_q <= mbt_reg_wdata[MBT_MA_W-1:0];
        MBT_RA_GAMMA: mbt_reg_shd_gamma_q <= mbt_reg_wdata[MBT_Q15_W-1:0];
        MBT_RA_P_REF: mbt_reg_shd_p_ref_q <= mbt_reg_wdata[MBT_P_W-1:0];
        MBT_RA_BLEND: if (OPP_EN) mbt_reg_shd_blend_q <= mbt_reg_wdata[MBT_Q15_W-1:0];
        MBT_RA_ORGAN_START:
        if (ORGAN_EN) mbt_reg_shd_organ_start_q <= mbt_reg_wdata[MBT_ANGLE_W-1:0];
        MBT_RA_ORGAN_WIDTH:
        if (ORGAN_EN) mbt_reg_shd_organ_width_q <= mbt_reg_wdata[MBT_ANGLE_W-1:0];
        MBT_RA_ORGAN_RAMP: if (ORGAN_EN) mbt_reg_shd_organ_ramp_q <= mbt_reg_wdata[MBT_ANGLE_W-1:0];
        MBT_RA_ORGAN_FLOOR: if (ORGAN_EN) mbt_reg_shd_organ_floor_q <= mbt_reg_wdata[MBT_Q15_W-1:0];
        MBT_RA_Z_ORIGIN: if (ZREF_EN) mbt_reg_shd_z_origin_q <= mbt_reg_wdata;
        MBT_RA_Z_SCALE: if (ZREF_EN) mbt_reg_shd_z_scale_q <= mbt_reg_wdata;
        MBT_RA_SLEW_UP: mbt_reg_shd_slew_up_q <= mbt_reg_wdata[MBT_MA_W-1:0];
        MBT_RA_SLEW_DOWN: mbt_reg_shd_slew_down_q <= mbt_reg_wdata[MBT_MA_W-1:0];
        MBT_RA_POWER_CAP: mbt_reg_shd_power_cap_q <= mbt_reg_wdata;
        MBT_RA_HEAT_LIMIT: mbt_reg_shd_heat_limit_q <= mbt_reg_wdata;
        MBT_RA_BUDGET: mbt_reg_shd_budget_q <= mbt_reg_wdata;
        MBT_RA_FALLBACK: mbt_reg_shd_fallback_q <= mbt_reg_wdata[MBT_MA_W-1:0];
        MBT_RA_RB_TOL: if (RB_EN) mbt_reg_shd_rb_tol_q <= mbt_reg_wdata[MBT_MA_W-1:0];
        MBT_RA_RB_COUNT: if (RB_EN) mbt_reg_shd_rb_count_q <= mbt_reg_wdata[7:0];
        MBT_RA_OPP_WEIGHT: if (OPP_EN) mbt_reg_shd_opp_weight_q <= mbt_reg_wdata[MBT_Q15_W-1:0];
        MBT_RA_ECG_CTRL:
        if (ECG_EN) begin
          mbt_reg_cfg_ecg_enable_q <= mbt_reg_wdata[MBT_ECGC_ENABLE];
          mbt_reg_cfg_ecg_mcode_q  <= mbt_reg_wdata[MBT_ECGC_MCODE_LSB+:MBT_ECG_MCODE_W];
        end
        MBT_RA_ECG_TOL: if (ECG_EN) mbt_reg_cfg_ecg_tol_q <= mbt_reg_wdata[MBT_ECG_TOL_W-1:0];
        MBT_RA_ECG_REFRACT: if (ECG_EN) mbt_reg_cfg_ecg_refract_q <= mbt_reg_wdata;
        MBT_RA_ECG_LOSS: if (ECG_EN) mbt_reg_cfg_ecg_loss_q <= mbt_reg_wdata;
        MBT_RA_ECG_GATE: if (ECG_EN) mbt_reg_shd_ecg_gate_q <= mbt_reg_wdata[0];
        MBT_RA_ECG_WINDOW:
        if (ECG_EN) begin
          mbt_reg_shd_ecg_start_q <= mbt_reg_wdata[MBT_PHASE_W-1:0];
          mbt_reg_shd_ecg_end_q   <= mbt_reg_wdata[MBT_ECGW_END_LSB+:MBT_PHASE_W];
        end
        MBT_RA_ECG_RAMP: if (ECG_EN) mbt_reg_shd_ecg_ramp_q <= mbt_reg_wdata[MBT_PHASE_W-1:0];
        MBT_RA_ECG_FLOOR: if (ECG_EN) mbt_reg_shd_ecg_floor_q <= mbt_reg_wdata[MBT_Q15_W-1:0];
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================
  assign mbt_reg_cfg_nch           = mbt_reg_cfg_nch_q;
  assign mbt_reg_cfg_nrg           = mbt_reg_cfg_nrg_q;
  assign mbt_reg_cfg_nviews        = mbt_reg_cfg_nviews_q;
  assign mbt_reg_cfg_lookahead     = mbt_reg_cfg_lookahead_q;
  assign mbt_reg_cfg_helical       = mbt_reg_cfg_helical_q;
  assign mbt_reg_cfg_lead_last     = mbt_reg_cfg_lead_last_q;
  assign mbt_reg_cfg_kv            = mbt_reg_cfg_kv_tab_q[mbt_reg_cfg_kv_sel_q];
  assign mbt_reg_cfg_ma_min        = mbt_reg_cfg_kv_min_tab_q[mbt_reg_cfg_kv_sel_q];
  assign mbt_reg_cfg_ma_max        = mbt_reg_cfg_kv_max_tab_q[mbt_reg_cfg_kv_sel_q];
  assign mbt_reg_cfg_bhc_c1        = BHC_EN ? mbt_reg_cfg_bhc_c1_q : 16'd0;
  assign mbt_reg_cfg_bhc_c2        = BHC_EN ? mbt_reg_cfg_bhc_c2_q : 16'd0;
  assign mbt_reg_cfg_bhc_c3        = BHC_EN ? mbt_reg_cfg_bhc_c3_q : 16'd0;
  assign mbt_reg_cfg_heat_kcool    = mbt_reg_cfg_heat_kcool_q;
  assign mbt_reg_cfg_heat_kheat    = mbt_reg_cfg_heat_kheat_q;
  assign mbt_reg_cfg_heat_shift    = mbt_reg_cfg_heat_shift_q;
  assign mbt_reg_cfg_heat_init     = mbt_reg_cfg_heat_init_q;
  assign mbt_reg_cfg_ack_deadline  = mbt_reg_cfg_ack_deadline_q;
  assign mbt_reg_cfg_loop_latency  = RB_EN ? mbt_reg_cfg_loop_latency_q : {MBT_LOOP_LAT_W{1'b0}};
  assign mbt_reg_cfg_view_period   = mbt_reg_cfg_view_period_q;
  assign mbt_reg_cfg_fit_det_floor = mbt_reg_cfg_fit_det_floor_q;
  assign mbt_reg_cfg_ecg_enable    = ECG_EN && mbt_reg_cfg_ecg_enable_q;
  assign mbt_reg_cfg_ecg_mcode     = ECG_EN ? mbt_reg_cfg_ecg_mcode_q : {MBT_ECG_MCODE_W{1'b0}};
  assign mbt_reg_cfg_ecg_tol       = ECG_EN ? mbt_reg_cfg_ecg_tol_q : {MBT_ECG_TOL_W{1'b0}};
  assign mbt_reg_cfg_ecg_refract   = ECG_EN ? mbt_reg_cfg_ecg_refract_q : {MBT_ECG_TIME_W{1'b0}};
  assign mbt_reg_cfg_ecg_loss      = ECG_EN ? mbt_reg_cfg_ecg_loss_q : {MBT_ECG_TIME_W{1'b0}};

  assign mbt_reg_shd_ma_ref        = mbt_reg_shd_ma_ref_q;
  assign mbt_reg_shd_gamma         = mbt_reg_shd_gamma_q;
  assign mbt_reg_shd_p_ref         = mbt_reg_shd_p_ref_q;
  assign mbt_reg_shd_blend         = OPP_EN ? mbt_reg_shd_blend_q : {MBT_Q15_W{1'b0}};
  assign mbt_reg_shd_organ_start   = ORGAN_EN ? mbt_reg_shd_organ_start_q : {MBT_ANGLE_W{1'b0}};
  assign mbt_reg_shd_organ_width   = ORGAN_EN ? mbt_reg_shd_organ_width_q : {MBT_ANGLE_W{1'b0}};
  assign mbt_reg_shd_organ_ramp    = ORGAN_EN ? mbt_reg_shd_organ_ramp_q : {MBT_ANGLE_W{1'b0}};
  assign mbt_reg_shd_organ_floor   = ORGAN_EN ? mbt_reg_shd_organ_floor_q : {MBT_Q15_W{1'b0}};
  assign mbt_reg_shd_z_origin      = ZREF_EN ? mbt_reg_shd_z_origin_q : {MBT_COUCH_W{1'b0}};
  assign mbt_reg_shd_z_scale       = ZREF_EN ? mbt_reg_shd_z_scale_q : 32'd0;
  assign mbt_reg_shd_slew_up       = mbt_reg_shd_slew_up_q;
  assign mbt_reg_shd_slew_down     = mbt_reg_shd_slew_down_q;
  assign mbt_reg_shd_power_cap     = mbt_reg_shd_power_cap_q;
  assign mbt_reg_shd_heat_limit    = mbt_reg_shd_heat_limit_q;
  assign mbt_reg_shd_budget        = mbt_reg_shd_budget_q;
  assign mbt_reg_shd_fallback      = mbt_reg_shd_fallback_q;
  assign mbt_reg_shd_rb_tol        = RB_EN ? mbt_reg_shd_rb_tol_q : {MBT_MA_W{1'b0}};
  assign mbt_reg_shd_rb_count      = RB_EN ? mbt_reg_shd_rb_count_q : 8'd0;
  assign mbt_reg_shd_opp_weight    = OPP_EN ? mbt_reg_shd_opp_weight_q : {MBT_Q15_W{1'b0}};
  assign mbt_reg_shd_ecg_gate      = ECG_EN && mbt_reg_shd_ecg_gate_q;
  assign mbt_reg_shd_ecg_start     = ECG_EN ? mbt_reg_shd_ecg_start_q : {MBT_PHASE_W{1'b0}};
  assign mbt_reg_shd_ecg_end       = ECG_EN ? mbt_reg_shd_ecg_end_q : {MBT_PHASE_W{1'b0}};
  assign mbt_reg_shd_ecg_ramp      = ECG_EN ? mbt_reg_shd_ecg_ramp_q : {MBT_PHASE_W{1'b0}};
  assign mbt_reg_shd_ecg_floor     = ECG_EN ? mbt_reg_shd_ecg_floor_q : {MBT_Q15_W{1'b0}};

  assign mbt_reg_enable            = mbt_reg_enabled;
  assign mbt_reg_commit_armed      = mbt_reg_armed;

  // ==========================================================================
  // Attach and frame starts
  // ==========================================================================
  // Angle and link leave this unit's armed and the serializer's ready out of
  // their strobes, so that no unit has a path from an input port to an
  // output port. The ANDs are formed here once and shared by the blocks.
  assign mbt_reg_commit_attach     = mbt_ang_commit_slot && mbt_reg_armed;
  assign mbt_reg_frame_new         = mbt_glk_frame_new_offer && mbt_cmd_tready;
  assign mbt_reg_frame_resend      = mbt_glk_resend_offer && mbt_cmd_tready;

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================
  wire [MBT_REG_WA_W-1:0] mbt_reg_read_word = mbt_paddr[MBT_REG_WA_W+1:2];

  wire [MBT_WORD_W-1:0] mbt_reg_status_word = {
    16'h0000,
    mbt_chk_cause,
    mbt_reg_first,
    mbt_reg_hist_kept,
    mbt_chk_safe,
    mbt_reg_val_busy,
    mbt_reg_drained,
    mbt_reg_attached,
    mbt_reg_armed,
    mbt_reg_enabled
  };

  wire [MBT_WORD_W-1:0] mbt_reg_feature_word = {
    MBT_RELEASE_MAJOR,
    MBT_RELEASE_MINOR,
    {(MBT_WORD_W - 2 * MBT_RELEASE_W - MBT_FEAT_W) {1'b0}},
    ECG_EN,
    RB_EN,
    BHC_EN,
    OPP_EN,
    ZREF_EN,
    ORGAN_EN
  };

  // ECG status and control words
  wire [MBT_WORD_W-1:0] mbt_reg_ecg_status_word = {
    {(MBT_WORD_W - MBT_ECGS_COUNT_LSB - MBT_ECG_COUNT_W) {1'b0}},
    mbt_ecg_hist_count,
    mbt_ecg_set_valid,
    mbt_reg_cfg_ecg_enable,
    mbt_ecg_state
  };
  wire [MBT_WORD_W-1:0] mbt_reg_ecg_ctrl_word = {
    {(MBT_WORD_W - MBT_ECGC_MCODE_LSB - MBT_ECG_MCODE_W) {1'b0}},
    mbt_reg_cfg_ecg_mcode,
    {(MBT_ECGC_MCODE_LSB - 1) {1'b0}},
    mbt_reg_cfg_ecg_enable
  };

  always @(*) begin
    case (mbt_reg_read_word)
      MBT_RA_FEATURE: mbt_reg_rdata = mbt_reg_feature_word;
      MBT_RA_STATUS: mbt_reg_rdata = mbt_reg_status_word;
      MBT_RA_VAL_RESULT: mbt_reg_rdata = {{(31 - MBT_VR_DONE) {1'b0}}, mbt_reg_val_result};
      MBT_RA_INT_STATUS: mbt_reg_rdata = {{(32 - MBT_INT_W) {1'b0}}, mbt_reg_int_status};
      MBT_RA_INT_ENABLE: mbt_reg_rdata = {{(32 - MBT_INT_W) {1'b0}}, mbt_reg_int_enable};
      MBT_RA_SEQ: mbt_reg_rdata = {mbt_glk_seq_next, mbt_ing_seq_next};
      MBT_RA_HEAT_LIM: mbt_reg_rdata = mbt_lim_heat;
      MBT_RA_HEAT_CHK: mbt_reg_rdata = mbt_chk_heat;
      MBT_RA_COMMIT_COUNT: mbt_reg_rdata = mbt_reg_commit_count;
      MBT_RA_ECG_STATUS: mbt_reg_rdata = ECG_EN ? mbt_reg_ecg_status_word : 32'd0;
      MBT_RA_ECG_LAST_RR: mbt_reg_rdata = ECG_EN ? mbt_ecg_last_rr : 32'd0;
      MBT_RA_ECG_MEAN: mbt_reg_rdata = ECG_EN ? mbt_ecg_mean : 32'd0;
      MBT_RA_ECG_R_COUNT: mbt_reg_rdata = ECG_EN ? mbt_ecg_r_count : 32'd0;
      MBT_RA_EVT_STATUS:
      mbt_reg_rdata = {
        23'd0,
        mbt_reg_int_status[MBT_INT_EVT_OVERFLOW],
        {(8 - MBT_EVT_FIFO_CNT_W) {1'b0}},
        mbt_reg_evt_count
      };
      MBT_RA_EVT_HEAD:
      mbt_reg_rdata = {!mbt_reg_evt_empty, 7'd0, mbt_reg_evt_head_seq, mbt_reg_evt_head_code};
      MBT_RA_EVT_DATA: mbt_reg_rdata = mbt_reg_evt_head_data;
      MBT_RA_EVT_DROPS: mbt_reg_rdata = mbt_reg_evt_drops;
      MBT_RA_GEOMETRY:
      mbt_reg_rdata = {12'd0, mbt_reg_cfg_nrg_q, {(16 - MBT_NCH_W) {1'b0}}, mbt_reg_cfg_nch_q};
      MBT_RA_NVIEWS: mbt_reg_rdata = {{(32 - MBT_NVIEWS_W) {1'b0}}, mbt_reg_cfg_nviews_q};
      MBT_RA_LOOKAHEAD: mbt_reg_rdata = {{(32 - MBT_LOOKAHEAD_W) {1'b0}}, mbt_reg_cfg_lookahead_q};
      MBT_RA_SCAN_MODE: mbt_reg_rdata = {30'd0, mbt_reg_cfg_lead_last_q, mbt_reg_cfg_helical_q};
      MBT_RA_KV_SEL: mbt_reg_rdata = {{(32 - MBT_KV_SEL_W) {1'b0}}, mbt_reg_cfg_kv_sel_q};
      MBT_RA_KV0: mbt_reg_rdata = {24'd0, mbt_reg_cfg_kv_tab_q[0]};
      MBT_RA_KV1: mbt_reg_rdata = {24'd0, mbt_reg_cfg_kv_tab_q[1]};
      MBT_RA_KV2: mbt_reg_rdata = {24'd0, mbt_reg_cfg_kv_tab_q[2]};
      MBT_RA_KV3: mbt_reg_rdata = {24'd0, mbt_reg_cfg_kv_tab_q[3]};
      MBT_RA_KV0_LIMITS: mbt_reg_rdata = {mbt_reg_cfg_kv_max_tab_q[0], mbt_reg_cfg_kv_min_tab_q[0]};
      MBT_RA_KV1_LIMITS: mbt_reg_rdata = {mbt_reg_cfg_kv_max_tab_q[1], mbt_reg_cfg_kv_min_tab_q[1]};
      MBT_RA_KV2_LIMITS: mbt_reg_rdata = {mbt_reg_cfg_kv_max_tab_q[2], mbt_reg_cfg_kv_min_tab_q[2]};
      MBT_RA_KV3_LIMITS: mbt_reg_rdata = {mbt_reg_cfg_kv_max_tab_q[3], mbt_reg_cfg_kv_min_tab_q[3]};
      MBT_RA_BHC_C1: mbt_reg_rdata = {16'd0, mbt_reg_cfg_bhc_c1};
      MBT_RA_BHC_C2: mbt_reg_rdata = {16'd0, mbt_reg_cfg_bhc_c2};
      MBT_RA_BHC_C3: mbt_reg_rdata = {16'd0, mbt_reg_cfg_bhc_c3};
      MBT_RA_HEAT_KCOOL: mbt_reg_rdata = mbt_reg_cfg_heat_kcool_q;
      MBT_RA_HEAT_KHEAT: mbt_reg_rdata = {16'd0, mbt_reg_cfg_heat_kheat_q};
      MBT_RA_HEAT_SHIFT: mbt_reg_rdata = {26'd0, mbt_reg_cfg_heat_shift_q};
      MBT_RA_HEAT_INIT: mbt_reg_rdata = mbt_reg_cfg_heat_init_q;
      MBT_RA_ACK_DEADLINE:
      mbt_reg_rdata = {{(32 - MBT_DEADLINE_W) {1'b0}}, mbt_reg_cfg_ack_deadline_q};
      MBT_RA_LOOP_LATENCY:
      mbt_reg_rdata = {{(32 - MBT_LOOP_LAT_W) {1'b0}}, mbt_reg_cfg_loop_latency};
      MBT_RA_VIEW_PERIOD: mbt_reg_rdata = {{(32 - MBT_PERIOD_W) {1'b0}}, mbt_reg_cfg_view_period_q};
      MBT_RA_FIT_DET_FLOOR: mbt_reg_rdata = mbt_reg_cfg_fit_det_floor_q;
      MBT_RA_ECG_CTRL: mbt_reg_rdata = mbt_reg_ecg_ctrl_word;
      MBT_RA_ECG_TOL: mbt_reg_rdata = {{(32 - MBT_ECG_TOL_W) {1'b0}}, mbt_reg_cfg_ecg_tol};
      MBT_RA_ECG_REFRACT: mbt_reg_rdata = mbt_reg_cfg_ecg_refract;
      MBT_RA_ECG_LOSS: mbt_reg_rdata = mbt_reg_cfg_ecg_loss;
      MBT_RA_MA_REF: mbt_reg_rdata = {16'd0, mbt_reg_shd_ma_ref_q};
      MBT_RA_GAMMA: mbt_reg_rdata = {16'd0, mbt_reg_shd_gamma_q};
      MBT_RA_P_REF: mbt_reg_rdata = {16'd0, mbt_reg_shd_p_ref_q};
      MBT_RA_BLEND: mbt_reg_rdata = {16'd0, mbt_reg_shd_blend};
      MBT_RA_ORGAN_START: mbt_reg_rdata = {12'd0, mbt_reg_shd_organ_start};
      MBT_RA_ORGAN_WIDTH: mbt_reg_rdata = {12'd0, mbt_reg_shd_organ_width};
      MBT_RA_ORGAN_RAMP: mbt_reg_rdata = {12'd0, mbt_reg_shd_organ_ramp};
      MBT_RA_ORGAN_FLOOR: mbt_reg_rdata = {16'd0, mbt_reg_shd_organ_floor};
      MBT_RA_Z_ORIGIN: mbt_reg_rdata = mbt_reg_shd_z_origin;
      MBT_RA_Z_SCALE: mbt_reg_rdata = mbt_reg_shd_z_scale;
      MBT_RA_SLEW_UP: mbt_reg_rdata = {16'd0, mbt_reg_shd_slew_up_q};
      MBT_RA_SLEW_DOWN: mbt_reg_rdata = {16'd0, mbt_reg_shd_slew_down_q};
      MBT_RA_POWER_CAP: mbt_reg_rdata = mbt_reg_shd_power_cap_q;
      MBT_RA_HEAT_LIMIT: mbt_reg_rdata = mbt_reg_shd_heat_limit_q;
      MBT_RA_BUDGET: mbt_reg_rdata = mbt_reg_shd_budget_q;
      MBT_RA_FALLBACK: mbt_reg_rdata = {16'd0, mbt_reg_shd_fallback_q};
      MBT_RA_RB_TOL: mbt_reg_rdata = {16'd0, mbt_reg_shd_rb_tol};
      MBT_RA_RB_COUNT: mbt_reg_rdata = {24'd0, mbt_reg_shd_rb_count};
      MBT_RA_OPP_WEIGHT: mbt_reg_rdata = {16'd0, mbt_reg_shd_opp_weight};
      MBT_RA_ECG_GATE: mbt_reg_rdata = {31'd0, mbt_reg_shd_ecg_gate};
      MBT_RA_ECG_WINDOW: mbt_reg_rdata = {mbt_reg_shd_ecg_end, mbt_reg_shd_ecg_start};
      MBT_RA_ECG_RAMP: mbt_reg_rdata = {16'd0, mbt_reg_shd_ecg_ramp};
      MBT_RA_ECG_FLOOR: mbt_reg_rdata = {16'd0, mbt_reg_shd_ecg_floor};
      MBT_RA_DRV_PCAP_MA: mbt_reg_rdata = {16'd0, mbt_reg_drv_pcap_ma};
      MBT_RA_DRV_HEAT_RECIP_LO: mbt_reg_rdata = mbt_reg_drv_heat_recip[31:0];
      MBT_RA_DRV_HEAT_RECIP_HI: mbt_reg_rdata = {16'd0, mbt_reg_drv_heat_recip[47:32]};
      MBT_RA_DRV_NOM_INCR: mbt_reg_rdata = mbt_reg_drv_nom_incr;
      MBT_RA_DRV_WINDOW: mbt_reg_rdata = {{(32 - MBT_WINDOW_W) {1'b0}}, mbt_reg_drv_window};
      MBT_RA_DRV_ECG_SLOPE: mbt_reg_rdata = mbt_reg_drv_ecg_slope;
      default: mbt_reg_rdata = mbt_reg_stat_rdata;
    endcase
  end

  // ==========================================================================
  // APB front end
  // ==========================================================================
  mbt_reg_apb #(
      .ORGAN_WINDOW_ON  (ORGAN_WINDOW_ON),
      .ZREF_ON          (ZREF_ON),
      .OPPOSITE_ON      (OPPOSITE_ON),
      .BEAM_HARDENING_ON(BEAM_HARDENING_ON),
      .READBACK_ON      (READBACK_ON),
      .ECG_ON           (ECG_ON)
  ) u_apb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_psel             (mbt_psel),
      .mbt_penable          (mbt_penable),
      .mbt_pwrite           (mbt_pwrite),
      .mbt_paddr            (mbt_paddr),
      .mbt_pwdata           (mbt_pwdata),
      .mbt_pstrb            (mbt_pstrb),
      .mbt_prdata           (mbt_prdata),
      .mbt_pready           (mbt_pready),
      .mbt_pslverr          (mbt_pslverr),
      .mbt_reg_enabled      (mbt_reg_enabled),
      .mbt_reg_vbusy        (mbt_reg_val_busy),
      .mbt_reg_armed        (mbt_reg_armed),
      .mbt_reg_attached     (mbt_reg_attached),
      .mbt_reg_drained      (mbt_reg_drained),
      .mbt_reg_ecg_enable   (mbt_reg_cfg_ecg_enable),
      .mbt_reg_ecg_tol      (mbt_reg_cfg_ecg_tol),
      .mbt_reg_ecg_refract  (mbt_reg_cfg_ecg_refract),
      .mbt_reg_ecg_loss     (mbt_reg_cfg_ecg_loss),
      .mbt_reg_commit_attach(mbt_reg_commit_attach),
      .mbt_reg_apb_evt_free (mbt_reg_apb_evt_free),
      .mbt_reg_rdata        (mbt_reg_rdata),
      .mbt_reg_evt_empty    (mbt_reg_evt_empty),
      .mbt_ing_gtab_rdata   (mbt_ing_gtab_rdata),
      .mbt_zrf_ztab_rdata   (mbt_zrf_ztab_rdata),
      .mbt_reg_we           (mbt_reg_we),
      .mbt_reg_waddr        (mbt_reg_waddr),
      .mbt_reg_wdata        (mbt_reg_wdata),
      .mbt_reg_cmd          (mbt_reg_cmd),
      .mbt_reg_evt_pop      (mbt_reg_evt_pop),
      .mbt_reg_apb_evt_push (mbt_reg_apb_evt_push),
      .mbt_reg_apb_evt_data (mbt_reg_apb_evt_data),
      .mbt_reg_gtab_req     (mbt_reg_gtab_req),
      .mbt_reg_gtab_we      (mbt_reg_gtab_we),
      .mbt_reg_gtab_addr    (mbt_reg_gtab_addr),
      .mbt_reg_gtab_wdata   (mbt_reg_gtab_wdata),
      .mbt_reg_ztab_req     (mbt_reg_ztab_req),
      .mbt_reg_ztab_we      (mbt_reg_ztab_we),
      .mbt_reg_ztab_addr    (mbt_reg_ztab_addr),
      .mbt_reg_ztab_wdata   (mbt_reg_ztab_wdata)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  wire mbt_reg_int_clear = mbt_reg_we && (mbt_reg_waddr == MBT_RA_INT_STATUS);
  wire mbt_reg_int_enable_we = mbt_reg_we && (mbt_reg_waddr == MBT_RA_INT_ENABLE);

  mbt_reg_ctl u_ctl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cmd            (mbt_reg_cmd),
      .mbt_reg_val_busy       (mbt_reg_val_busy),
      .mbt_reg_val_done       (mbt_reg_val_done),
      .mbt_reg_val_pass       (mbt_reg_val_pass),
      .mbt_reg_val_reasons    (mbt_reg_val_reasons),
      .mbt_reg_val_clear      (mbt_reg_val_clear),
      .mbt_reg_val_heat_over  (mbt_reg_val_heat_over),
      .mbt_reg_commit_attach  (mbt_reg_commit_attach),
      .mbt_glk_commit_done    (mbt_glk_commit_done),
      .mbt_chk_safe           (mbt_chk_safe),
      .mbt_reg_evt_empty      (mbt_reg_evt_empty),
      .mbt_reg_evt_dropped    (mbt_reg_evt_dropped),
      .mbt_reg_stat_close     (mbt_reg_stat_close),
      .mbt_reg_int_clear      (mbt_reg_int_clear),
      .mbt_reg_int_enable_we  (mbt_reg_int_enable_we),
      .mbt_reg_wdata          (mbt_reg_wdata),
      .mbt_reg_cfg_nviews     (mbt_reg_cfg_nviews),
      .mbt_reg_cfg_kv         (mbt_reg_cfg_kv),
      .mbt_reg_cfg_ma_min     (mbt_reg_cfg_ma_min),
      .mbt_reg_cfg_ma_max     (mbt_reg_cfg_ma_max),
      .mbt_reg_shd_budget     (mbt_reg_shd_budget),
      .mbt_reg_shd_heat_limit (mbt_reg_shd_heat_limit),
      .mbt_reg_enable         (mbt_reg_enabled),
      .mbt_reg_cfg_load       (mbt_reg_cfg_load),
      .mbt_reg_commit_armed   (mbt_reg_armed),
      .mbt_reg_attached       (mbt_reg_attached),
      .mbt_reg_hist_clear     (mbt_reg_hist_clear),
      .mbt_reg_heat_init      (mbt_reg_heat_init),
      .mbt_reg_safe_clear     (mbt_reg_safe_clear),
      .mbt_reg_first          (mbt_reg_first),
      .mbt_reg_hist_kept      (mbt_reg_hist_kept),
      .mbt_reg_hist_budget    (mbt_reg_hist_budget),
      .mbt_reg_limit_in_force (mbt_reg_limit_in_force),
      .mbt_reg_last_nviews    (mbt_reg_last_nviews),
      .mbt_reg_last_kv        (mbt_reg_last_kv),
      .mbt_reg_last_min       (mbt_reg_last_min),
      .mbt_reg_last_max       (mbt_reg_last_max),
      .mbt_reg_val_start      (mbt_reg_val_start),
      .mbt_reg_val_commit     (mbt_reg_val_commit),
      .mbt_reg_val_abort      (mbt_reg_val_abort),
      .mbt_reg_val_result     (mbt_reg_val_result),
      .mbt_reg_int_status     (mbt_reg_int_status),
      .mbt_reg_int_enable     (mbt_reg_int_enable),
      .mbt_irq                (mbt_irq),
      .mbt_reg_commit_count   (mbt_reg_commit_count),
      .mbt_reg_enable_pass    (mbt_reg_enable_pass),
      .mbt_reg_safe_rise      (mbt_reg_safe_rise),
      .mbt_reg_val_evt_push   (mbt_reg_val_evt_push),
      .mbt_reg_val_evt_code   (mbt_reg_val_evt_code),
      .mbt_reg_val_evt_data   (mbt_reg_val_evt_data),
      .mbt_reg_done_evt_push  (mbt_reg_done_evt_push),
      .mbt_reg_done_evt_data  (mbt_reg_done_evt_data),
      .mbt_reg_evt_drops_clear(mbt_reg_evt_drops_clear)
  );

  // ==========================================================================
  // Validation
  // ==========================================================================
  mbt_reg_valid #(
      .ECG_ON(ECG_ON)
  ) u_valid (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .mbt_reg_val_start       (mbt_reg_val_start),
      .mbt_reg_val_commit      (mbt_reg_val_commit),
      .mbt_reg_val_abort       (mbt_reg_val_abort),
      .mbt_reg_cfg_nch         (mbt_reg_cfg_nch_q),
      .mbt_reg_cfg_nrg         (mbt_reg_cfg_nrg_q),
      .mbt_reg_cfg_nviews      (mbt_reg_cfg_nviews_q),
      .mbt_reg_cfg_lookahead   (mbt_reg_cfg_lookahead_q),
      .mbt_reg_cfg_kv          (mbt_reg_cfg_kv),
      .mbt_reg_cfg_ma_min      (mbt_reg_cfg_ma_min),
      .mbt_reg_cfg_ma_max      (mbt_reg_cfg_ma_max),
      .mbt_reg_cfg_heat_kcool  (mbt_reg_cfg_heat_kcool_q),
      .mbt_reg_cfg_heat_kheat  (mbt_reg_cfg_heat_kheat_q),
      .mbt_reg_cfg_heat_shift  (mbt_reg_cfg_heat_shift_q),
      .mbt_reg_cfg_heat_init   (mbt_reg_cfg_heat_init_q),
      .mbt_reg_cfg_ack_deadline(mbt_reg_cfg_ack_deadline_q),
      .mbt_reg_cfg_view_period (mbt_reg_cfg_view_period_q),
      .mbt_reg_cfg_ecg_enable  (mbt_reg_cfg_ecg_enable),
      .mbt_reg_shd_power_cap   (mbt_reg_shd_power_cap_q),
      .mbt_reg_shd_heat_limit  (mbt_reg_shd_heat_limit_q),
      .mbt_reg_shd_budget      (mbt_reg_shd_budget_q),
      .mbt_reg_shd_fallback    (mbt_reg_shd_fallback_q),
      .mbt_reg_shd_ecg_gate    (mbt_reg_shd_ecg_gate),
      .mbt_reg_shd_ecg_start   (mbt_reg_shd_ecg_start),
      .mbt_reg_shd_ecg_end     (mbt_reg_shd_ecg_end),
      .mbt_reg_shd_ecg_ramp    (mbt_reg_shd_ecg_ramp),
      .mbt_reg_shd_ecg_floor   (mbt_reg_shd_ecg_floor),
      .mbt_lim_heat            (mbt_lim_heat),
      .mbt_chk_heat            (mbt_chk_heat),
      .mbt_reg_val_not_drained (mbt_reg_not_drained),
      .mbt_reg_first           (mbt_reg_first),
      .mbt_reg_hist_kept       (mbt_reg_hist_kept),
      .mbt_reg_hist_budget     (mbt_reg_hist_budget),
      .mbt_reg_limit_in_force  (mbt_reg_limit_in_force),
      .mbt_reg_last_nviews     (mbt_reg_last_nviews),
      .mbt_reg_last_kv         (mbt_reg_last_kv),
      .mbt_reg_last_min        (mbt_reg_last_min),
      .mbt_reg_last_max        (mbt_reg_last_max),
      .mbt_reg_val_slot_free   (mbt_reg_val_evt_free),
      .mbt_reg_val_busy        (mbt_reg_val_busy),
      .mbt_reg_val_done        (mbt_reg_val_done),
      .mbt_reg_val_pass        (mbt_reg_val_pass),
      .mbt_reg_val_reasons     (mbt_reg_val_reasons),
      .mbt_reg_val_clear       (mbt_reg_val_clear),
      .mbt_reg_val_heat_over   (mbt_reg_val_heat_over),
      .mbt_reg_drv_pcap_ma     (mbt_reg_drv_pcap_ma),
      .mbt_reg_drv_heat_recip  (mbt_reg_drv_heat_recip),
      .mbt_reg_drv_nom_incr    (mbt_reg_drv_nom_incr),
      .mbt_reg_drv_window      (mbt_reg_drv_window),
      .mbt_reg_drv_ecg_slope   (mbt_reg_drv_ecg_slope)
  );

  // ==========================================================================
  // Events
  // ==========================================================================
  mbt_reg_evt #(
      .ECG_ON(ECG_ON)
  ) u_evt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_ing_evt_valid      (mbt_ing_evt_valid),
      .mbt_ing_evt_code       (mbt_ing_evt_code),
      .mbt_ing_evt_seq        (mbt_ing_evt_seq),
      .mbt_ing_evt_data       (mbt_ing_evt_data),
      .mbt_lim_evt_valid      (mbt_lim_evt_valid),
      .mbt_lim_evt_code       (mbt_lim_evt_code),
      .mbt_lim_evt_seq        (mbt_lim_evt_seq),
      .mbt_lim_evt_data       (mbt_lim_evt_data),
      .mbt_chk_evt_valid      (mbt_chk_evt_valid),
      .mbt_chk_evt_code       (mbt_chk_evt_code),
      .mbt_chk_evt_seq        (mbt_chk_evt_seq),
      .mbt_chk_evt_data       (mbt_chk_evt_data),
      .mbt_glk_evt_valid      (mbt_glk_evt_valid),
      .mbt_glk_evt_code       (mbt_glk_evt_code),
      .mbt_glk_evt_seq        (mbt_glk_evt_seq),
      .mbt_glk_evt_data       (mbt_glk_evt_data),
      .mbt_ecg_evt_valid      (mbt_ecg_evt_valid),
      .mbt_ecg_evt_code       (mbt_ecg_evt_code),
      .mbt_ecg_evt_data       (mbt_ecg_evt_data),
      .mbt_reg_own_seq        (mbt_ing_seq_next),
      .mbt_reg_apb_evt_push   (mbt_reg_apb_evt_push),
      .mbt_reg_apb_evt_data   (mbt_reg_apb_evt_data),
      .mbt_reg_apb_evt_free   (mbt_reg_apb_evt_free),
      .mbt_reg_val_evt_push   (mbt_reg_val_evt_push),
      .mbt_reg_val_evt_code   (mbt_reg_val_evt_code),
      .mbt_reg_val_evt_data   (mbt_reg_val_evt_data),
      .mbt_reg_val_evt_free   (mbt_reg_val_evt_free),
      .mbt_reg_done_evt_push  (mbt_reg_done_evt_push),
      .mbt_reg_done_evt_data  (mbt_reg_done_evt_data),
      .mbt_reg_rot_evt_push   (mbt_reg_stat_close),
      .mbt_reg_rot_evt_data   (mbt_reg_stat_evt_data),
      .mbt_reg_evt_pop        (mbt_reg_evt_pop),
      .mbt_reg_evt_drops_clear(mbt_reg_evt_drops_clear),
      .mbt_reg_evt_empty      (mbt_reg_evt_empty),
      .mbt_reg_evt_count      (mbt_reg_evt_count),
      .mbt_reg_evt_head_code  (mbt_reg_evt_head_code),
      .mbt_reg_evt_head_seq   (mbt_reg_evt_head_seq),
      .mbt_reg_evt_head_data  (mbt_reg_evt_head_data),
      .mbt_reg_evt_drops      (mbt_reg_evt_drops),
      .mbt_reg_evt_dropped    (mbt_reg_evt_dropped)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  mbt_reg_stats #(
      .ECG_ON(ECG_ON)
  ) u_stats (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_enable       (mbt_reg_enabled),
      .mbt_reg_enable_pass  (mbt_reg_enable_pass),
      .mbt_reg_drained      (mbt_reg_drained),
      .mbt_reg_safe_rise    (mbt_reg_safe_rise),
      .mbt_chk_rec_valid    (mbt_chk_rec_valid),
      .mbt_chk_rec          (mbt_chk_rec),
      .mbt_lim_heat         (mbt_lim_heat),
      .mbt_chk_heat         (mbt_chk_heat),
      .mbt_ing_evt_valid    (mbt_ing_evt_valid),
      .mbt_ing_evt_code     (mbt_ing_evt_code),
      .mbt_reg_frame_new    (mbt_reg_frame_new),
      .mbt_reg_frame_resend (mbt_reg_frame_resend),
      .mbt_glk_ack_late     (mbt_glk_ack_late),
      .mbt_glk_ack_unknown  (mbt_glk_ack_unknown),
      .mbt_glk_rb_mismatch  (mbt_glk_rb_mismatch),
      .mbt_ecg_r_accepted   (mbt_ecg_r_accepted),
      .mbt_ecg_edge_ignored (mbt_ecg_edge_ignored),
      .mbt_ecg_suspend      (mbt_ecg_suspend),
      .mbt_reg_stat_word    (mbt_reg_read_word),
      .mbt_reg_stat_rdata   (mbt_reg_stat_rdata),
      .mbt_reg_stat_close   (mbt_reg_stat_close),
      .mbt_reg_stat_evt_data(mbt_reg_stat_evt_data)
  );

endmodule
