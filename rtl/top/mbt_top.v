// ============================================================================
// mbt_top.v : Maybole-ATCM tube-current modulation controller
// ============================================================================

module mbt_top #(
    parameter ORGAN_WINDOW_ON   = 1,
    parameter ZREF_ON           = 1,
    parameter OPPOSITE_ON       = 1,
    parameter BEAM_HARDENING_ON = 1,
    parameter READBACK_ON       = 1,
    parameter ECG_ON            = 1
) (
    input wire mbt_clk,
    input wire mbt_rst_n,

    // DAS preview stream
    input  wire        mbt_das_tvalid,
    output wire        mbt_das_tready,
    input  wire [31:0] mbt_das_tdata,
    input  wire        mbt_das_tlast,

    // generator readback and ack
    input  wire        mbt_rb_tvalid,
    output wire        mbt_rb_tready,
    input  wire [15:0] mbt_rb_tdata,
    input  wire [15:0] mbt_rb_tuser,

    // APB4 completer
    input  wire        mbt_psel,
    input  wire        mbt_penable,
    input  wire        mbt_pwrite,
    input  wire [15:0] mbt_paddr,
    input  wire [31:0] mbt_pwdata,
    input  wire [ 3:0] mbt_pstrb,
    input  wire [ 2:0] mbt_pprot,
    output wire [31:0] mbt_prdata,
    output wire        mbt_pready,
    output wire        mbt_pslverr,

    // command link to the serializer
    output wire       mbt_cmd_tvalid,
    input  wire       mbt_cmd_tready,
    output wire [7:0] mbt_cmd_tdata,
    output wire       mbt_cmd_tlast,

    output wire mbt_irq,
    output wire mbt_safe_state,

    // R-wave trigger, asynchronous
    input wire mbt_ecg_trigger
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire mbt_rst_sync_n;

  mbt_rst_sync u_rst_sync (
      .clk      (mbt_clk),
      .rst_in_n (mbt_rst_n),
      .rst_out_n(mbt_rst_sync_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // configuration, static
  wire [       MBT_NCH_W-1:0] mbt_reg_cfg_nch;
  wire [       MBT_NRG_W-1:0] mbt_reg_cfg_nrg;
  wire [    MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  wire [ MBT_LOOKAHEAD_W-1:0] mbt_reg_cfg_lookahead;
  wire                        mbt_reg_cfg_helical;
  wire                        mbt_reg_cfg_lead_last;
  wire [        MBT_KV_W-1:0] mbt_reg_cfg_kv;
  wire [        MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  wire [        MBT_MA_W-1:0] mbt_reg_cfg_ma_max;
  wire [     MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c1;
  wire [     MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c2;
  wire [     MBT_BHC_C_W-1:0] mbt_reg_cfg_bhc_c3;
  wire [     MBT_KCOOL_W-1:0] mbt_reg_cfg_heat_kcool;
  wire [     MBT_KHEAT_W-1:0] mbt_reg_cfg_heat_kheat;
  wire [MBT_HEAT_SHIFT_W-1:0] mbt_reg_cfg_heat_shift;
  wire [      MBT_HEAT_W-1:0] mbt_reg_cfg_heat_init;
  wire [  MBT_DEADLINE_W-1:0] mbt_reg_cfg_ack_deadline;
  wire [  MBT_LOOP_LAT_W-1:0] mbt_reg_cfg_loop_latency;
  wire [    MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  wire [ MBT_DET_FLOOR_W-1:0] mbt_reg_cfg_fit_det_floor;
  wire                        mbt_reg_cfg_ecg_enable;
  wire [ MBT_ECG_MCODE_W-1:0] mbt_reg_cfg_ecg_mcode;
  wire [   MBT_ECG_TOL_W-1:0] mbt_reg_cfg_ecg_tol;
  wire [  MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract;
  wire [  MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss;

  // configuration, shadow set
  wire [        MBT_MA_W-1:0] mbt_reg_shd_ma_ref;
  wire [       MBT_Q15_W-1:0] mbt_reg_shd_gamma;
  wire [         MBT_P_W-1:0] mbt_reg_shd_p_ref;
  wire [       MBT_Q15_W-1:0] mbt_reg_shd_blend;
  wire [     MBT_ANGLE_W-1:0] mbt_reg_shd_organ_start;
  wire [     MBT_ANGLE_W-1:0] mbt_reg_shd_organ_width;
  wire [     MBT_ANGLE_W-1:0] mbt_reg_shd_organ_ramp;
  wire [       MBT_Q15_W-1:0] mbt_reg_shd_organ_floor;
  wire [     MBT_COUCH_W-1:0] mbt_reg_shd_z_origin;
  wire [   MBT_Z_SCALE_W-1:0] mbt_reg_shd_z_scale;
  wire [        MBT_MA_W-1:0] mbt_reg_shd_slew_up;
  wire [        MBT_MA_W-1:0] mbt_reg_shd_slew_down;
  wire [     MBT_POWER_W-1:0] mbt_reg_shd_power_cap;
  wire [      MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit;
  wire [    MBT_BUDGET_W-1:0] mbt_reg_shd_budget;
  wire [        MBT_MA_W-1:0] mbt_reg_shd_fallback;
  wire [        MBT_MA_W-1:0] mbt_reg_shd_rb_tol;
  wire [  MBT_RB_COUNT_W-1:0] mbt_reg_shd_rb_count;
  wire [       MBT_Q15_W-1:0] mbt_reg_shd_opp_weight;
  wire                        mbt_reg_shd_ecg_gate;
  wire [     MBT_PHASE_W-1:0] mbt_reg_shd_ecg_start;
  wire [     MBT_PHASE_W-1:0] mbt_reg_shd_ecg_end;
  wire [     MBT_PHASE_W-1:0] mbt_reg_shd_ecg_ramp;
  wire [       MBT_Q15_W-1:0] mbt_reg_shd_ecg_floor;

  // configuration, derived constants
  wire [        MBT_MA_W-1:0] mbt_reg_drv_pcap_ma;
  wire [MBT_HEAT_RECIP_W-1:0] mbt_reg_drv_heat_recip;
  wire [      MBT_INCR_W-1:0] mbt_reg_drv_nom_incr;
  wire [    MBT_WINDOW_W-1:0] mbt_reg_drv_window;
  wire [ MBT_ECG_SLOPE_W-1:0] mbt_reg_drv_ecg_slope;

  // control
  wire                        mbt_reg_enable;
  wire                        mbt_reg_cfg_load;
  wire                        mbt_reg_commit_armed;
  wire                        mbt_reg_hist_clear;
  wire                        mbt_reg_heat_init;
  wire                        mbt_reg_safe_clear;

  // table windows
  wire                        mbt_reg_gtab_req;
  wire                        mbt_reg_gtab_we;
  wire [     MBT_GTAB_AW-1:0] mbt_reg_gtab_addr;
  wire [      MBT_GTAB_W-1:0] mbt_reg_gtab_wdata;
  wire [      MBT_GTAB_W-1:0] mbt_ing_gtab_rdata;
  wire                        mbt_reg_ztab_req;
  wire                        mbt_reg_ztab_we;
  wire [     MBT_ZTAB_AW-1:0] mbt_reg_ztab_addr;
  wire [      MBT_ZTAB_W-1:0] mbt_reg_ztab_wdata;
  wire [      MBT_ZTAB_W-1:0] mbt_zrf_ztab_rdata;

  // sample path
  wire                        mbt_ing_smp_valid;
  wire [      MBT_KIND_W-1:0] mbt_ing_smp_kind;
  wire [    MBT_SAMPLE_W-1:0] mbt_ing_smp_data;
  wire [        MBT_CH_W-1:0] mbt_ing_smp_ch;
  wire [        MBT_RG_W-1:0] mbt_ing_smp_rg;
  wire                        mbt_log_smp_valid;
  wire [      MBT_KIND_W-1:0] mbt_log_smp_kind;
  wire [         MBT_P_W-1:0] mbt_log_smp_p;
  wire [        MBT_CH_W-1:0] mbt_log_smp_ch;
  wire [        MBT_RG_W-1:0] mbt_log_smp_rg;
  wire                        mbt_red_valid;
  wire [         MBT_P_W-1:0] mbt_red_metric;

  // view records
  wire                        mbt_ing_rec_valid;
  wire [       MBT_REC_W-1:0] mbt_ing_rec;
  wire                        mbt_ang_rec_valid;
  wire [       MBT_REC_W-1:0] mbt_ang_rec;
  wire                        mbt_zrf_rec_valid;
  wire [       MBT_REC_W-1:0] mbt_zrf_rec;
  wire                        mbt_join_rec_valid;
  wire [       MBT_REC_W-1:0] mbt_join_rec;
  wire                        mbt_fit_rec_valid;
  wire [       MBT_REC_W-1:0] mbt_fit_rec;
  wire                        mbt_mod_rec_valid;
  wire [       MBT_REC_W-1:0] mbt_mod_rec;
  wire                        mbt_lim_rec_valid;
  wire [       MBT_REC_W-1:0] mbt_lim_rec;
  wire                        mbt_chk_rec_valid;
  wire [       MBT_REC_W-1:0] mbt_chk_rec;

  // ingest status
  wire                        mbt_ing_busy;
  wire [       MBT_SEQ_W-1:0] mbt_ing_seq_next;
  wire                        mbt_ing_skip_end;

  // commit and history
  wire                        mbt_ang_commit_slot;
  wire                        mbt_glk_commit_done;
  wire [       MBT_SEQ_W-1:0] mbt_glk_seq_next;
  wire [      MBT_HEAT_W-1:0] mbt_lim_heat;
  wire [      MBT_HEAT_W-1:0] mbt_chk_heat;

  // statistics facts
  wire                        mbt_glk_frame_new_offer;
  wire                        mbt_glk_resend_offer;
  wire                        mbt_glk_ack_late;
  wire                        mbt_glk_ack_unknown;
  wire                        mbt_glk_rb_mismatch;

  // ECG weight, state and facts
  wire [       MBT_Q15_W-1:0] mbt_ecg_weight;
  wire [    MBT_ECG_ST_W-1:0] mbt_ecg_state;
  wire                        mbt_ecg_set_valid;
  wire [ MBT_ECG_COUNT_W-1:0] mbt_ecg_hist_count;
  wire [  MBT_ECG_TIME_W-1:0] mbt_ecg_last_rr;
  wire [  MBT_ECG_TIME_W-1:0] mbt_ecg_mean;
  wire [  MBT_ECG_TIME_W-1:0] mbt_ecg_r_count;
  wire                        mbt_ecg_r_accepted;
  wire                        mbt_ecg_edge_ignored;
  wire                        mbt_ecg_suspend;

  // limiter and checker loop
  wire                        mbt_chk_fin_valid;
  wire [        MBT_MA_W-1:0] mbt_chk_fin_ma;

  // safe state
  wire                        mbt_chk_safe;
  wire [        MBT_MA_W-1:0] mbt_chk_fallback;
  wire [     MBT_CAUSE_W-1:0] mbt_chk_cause;
  wire                        mbt_chk_view_timeout;
  wire [     MBT_CAUSE_W-1:0] mbt_glk_cause;

  // events
  wire                        mbt_ing_evt_valid;
  wire [  MBT_EVT_CODE_W-1:0] mbt_ing_evt_code;
  wire [       MBT_SEQ_W-1:0] mbt_ing_evt_seq;
  wire [  MBT_EVT_DATA_W-1:0] mbt_ing_evt_data;
  wire                        mbt_lim_evt_valid;
  wire [  MBT_EVT_CODE_W-1:0] mbt_lim_evt_code;
  wire [       MBT_SEQ_W-1:0] mbt_lim_evt_seq;
  wire [  MBT_EVT_DATA_W-1:0] mbt_lim_evt_data;
  wire                        mbt_chk_evt_valid;
  wire [  MBT_EVT_CODE_W-1:0] mbt_chk_evt_code;
  wire [       MBT_SEQ_W-1:0] mbt_chk_evt_seq;
  wire [  MBT_EVT_DATA_W-1:0] mbt_chk_evt_data;
  wire                        mbt_glk_evt_valid;
  wire [  MBT_EVT_CODE_W-1:0] mbt_glk_evt_code;
  wire [       MBT_SEQ_W-1:0] mbt_glk_evt_seq;
  wire [  MBT_EVT_DATA_W-1:0] mbt_glk_evt_data;
  wire                        mbt_ecg_evt_valid;
  wire [  MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  wire [  MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;

  // ==========================================================================
  // Registers
  // ==========================================================================
  mbt_reg #(
      .ORGAN_WINDOW_ON  (ORGAN_WINDOW_ON),
      .ZREF_ON          (ZREF_ON),
      .OPPOSITE_ON      (OPPOSITE_ON),
      .BEAM_HARDENING_ON(BEAM_HARDENING_ON),
      .READBACK_ON      (READBACK_ON),
      .ECG_ON           (ECG_ON)
  ) u_reg (
      .clk                      (mbt_clk),
      .rst_n                    (mbt_rst_sync_n),
      .mbt_psel                 (mbt_psel),
      .mbt_penable              (mbt_penable),
      .mbt_pwrite               (mbt_pwrite),
      .mbt_paddr                (mbt_paddr),
      .mbt_pwdata               (mbt_pwdata),
      .mbt_pstrb                (mbt_pstrb),
      .mbt_pprot                (mbt_pprot),
      .mbt_prdata               (mbt_prdata),
      .mbt_pready               (mbt_pready),
      .mbt_pslverr              (mbt_pslverr),
      .mbt_irq                  (mbt_irq),
      .mbt_reg_cfg_nch          (mbt_reg_cfg_nch),
      .mbt_reg_cfg_nrg          (mbt_reg_cfg_nrg),
      .mbt_reg_cfg_nviews       (mbt_reg_cfg_nviews),
      .mbt_reg_cfg_lookahead    (mbt_reg_cfg_lookahead),
      .mbt_reg_cfg_helical      (mbt_reg_cfg_helical),
      .mbt_reg_cfg_lead_last    (mbt_reg_cfg_lead_last),
      .mbt_reg_cfg_kv           (mbt_reg_cfg_kv),
      .mbt_reg_cfg_ma_min       (mbt_reg_cfg_ma_min),
      .mbt_reg_cfg_ma_max       (mbt_reg_cfg_ma_max),
      .mbt_reg_cfg_bhc_c1       (mbt_reg_cfg_bhc_c1),
      .mbt_reg_cfg_bhc_c2       (mbt_reg_cfg_bhc_c2),
      .mbt_reg_cfg_bhc_c3       (mbt_reg_cfg_bhc_c3),
      .mbt_reg_cfg_heat_kcool   (mbt_reg_cfg_heat_kcool),
      .mbt_reg_cfg_heat_kheat   (mbt_reg_cfg_heat_kheat),
      .mbt_reg_cfg_heat_shift   (mbt_reg_cfg_heat_shift),
      .mbt_reg_cfg_heat_init    (mbt_reg_cfg_heat_init),
      .mbt_reg_cfg_ack_deadline (mbt_reg_cfg_ack_deadline),
      .mbt_reg_cfg_loop_latency (mbt_reg_cfg_loop_latency),
      .mbt_reg_cfg_view_period  (mbt_reg_cfg_view_period),
      .mbt_reg_cfg_fit_det_floor(mbt_reg_cfg_fit_det_floor),
      .mbt_reg_cfg_ecg_enable   (mbt_reg_cfg_ecg_enable),
      .mbt_reg_cfg_ecg_mcode    (mbt_reg_cfg_ecg_mcode),
      .mbt_reg_cfg_ecg_tol      (mbt_reg_cfg_ecg_tol),
      .mbt_reg_cfg_ecg_refract  (mbt_reg_cfg_ecg_refract),
      .mbt_reg_cfg_ecg_loss     (mbt_reg_cfg_ecg_loss),
      .mbt_reg_shd_ma_ref       (mbt_reg_shd_ma_ref),
      .mbt_reg_shd_gamma        (mbt_reg_shd_gamma),
      .mbt_reg_shd_p_ref        (mbt_reg_shd_p_ref),
      .mbt_reg_shd_blend        (mbt_reg_shd_blend),
      .mbt_reg_shd_organ_start  (mbt_reg_shd_organ_start),
      .mbt_reg_shd_organ_width  (mbt_reg_shd_organ_width),
      .mbt_reg_shd_organ_ramp   (mbt_reg_shd_organ_ramp),
      .mbt_reg_shd_organ_floor  (mbt_reg_shd_organ_floor),
      .mbt_reg_shd_z_origin     (mbt_reg_shd_z_origin),
      .mbt_reg_shd_z_scale      (mbt_reg_shd_z_scale),
      .mbt_reg_shd_slew_up      (mbt_reg_shd_slew_up),
      .mbt_reg_shd_slew_down    (mbt_reg_shd_slew_down),
      .mbt_reg_shd_power_cap    (mbt_reg_shd_power_cap),
      .mbt_reg_shd_heat_limit   (mbt_reg_shd_heat_limit),
      .mbt_reg_shd_budget       (mbt_reg_shd_budget),
      .mbt_reg_shd_fallback     (mbt_reg_shd_fallback),
      .mbt_reg_shd_rb_tol       (mbt_reg_shd_rb_tol),
      .mbt_reg_shd_rb_count     (mbt_reg_shd_rb_count),
      .mbt_reg_shd_opp_weight   (mbt_reg_shd_opp_weight),
      .mbt_reg_shd_ecg_gate     (mbt_reg_shd_ecg_gate),
      .mbt_reg_shd_ecg_start    (mbt_reg_shd_ecg_start),
      .mbt_reg_shd_ecg_end      (mbt_reg_shd_ecg_end),
      .mbt_reg_shd_ecg_ramp     (mbt_reg_shd_ecg_ramp),
      .mbt_reg_shd_ecg_floor    (mbt_reg_shd_ecg_floor),
      .mbt_reg_drv_pcap_ma      (mbt_reg_drv_pcap_ma),
      .mbt_reg_drv_heat_recip   (mbt_reg_drv_heat_recip),
      .mbt_reg_drv_nom_incr     (mbt_reg_drv_nom_incr),
      .mbt_reg_drv_window       (mbt_reg_drv_window),
      .mbt_reg_drv_ecg_slope    (mbt_reg_drv_ecg_slope),
      .mbt_reg_enable           (mbt_reg_enable),
      .mbt_reg_cfg_load         (mbt_reg_cfg_load),
      .mbt_reg_commit_armed     (mbt_reg_commit_armed),
      .mbt_reg_hist_clear       (mbt_reg_hist_clear),
      .mbt_reg_heat_init        (mbt_reg_heat_init),
      .mbt_reg_safe_clear       (mbt_reg_safe_clear),
      .mbt_reg_gtab_req         (mbt_reg_gtab_req),
      .mbt_reg_gtab_we          (mbt_reg_gtab_we),
      .mbt_reg_gtab_addr        (mbt_reg_gtab_addr),
      .mbt_reg_gtab_wdata       (mbt_reg_gtab_wdata),
      .mbt_ing_gtab_rdata       (mbt_ing_gtab_rdata),
      .mbt_reg_ztab_req         (mbt_reg_ztab_req),
      .mbt_reg_ztab_we          (mbt_reg_ztab_we),
      .mbt_reg_ztab_addr        (mbt_reg_ztab_addr),
      .mbt_reg_ztab_wdata       (mbt_reg_ztab_wdata),
      .mbt_zrf_ztab_rdata       (mbt_zrf_ztab_rdata),
      .mbt_ing_busy             (mbt_ing_busy),
      .mbt_ing_seq_next         (mbt_ing_seq_next),
      .mbt_glk_seq_next         (mbt_glk_seq_next),
      .mbt_ang_commit_slot      (mbt_ang_commit_slot),
      .mbt_glk_commit_done      (mbt_glk_commit_done),
      .mbt_lim_heat             (mbt_lim_heat),
      .mbt_chk_heat             (mbt_chk_heat),
      .mbt_chk_safe             (mbt_chk_safe),
      .mbt_chk_cause            (mbt_chk_cause),
      .mbt_chk_rec_valid        (mbt_chk_rec_valid),
      .mbt_chk_rec              (mbt_chk_rec),
      .mbt_glk_frame_new_offer  (mbt_glk_frame_new_offer),
      .mbt_glk_resend_offer     (mbt_glk_resend_offer),
      .mbt_cmd_tready           (mbt_cmd_tready),
      .mbt_glk_ack_late         (mbt_glk_ack_late),
      .mbt_glk_ack_unknown      (mbt_glk_ack_unknown),
      .mbt_glk_rb_mismatch      (mbt_glk_rb_mismatch),
      .mbt_ing_evt_valid        (mbt_ing_evt_valid),
      .mbt_ing_evt_code         (mbt_ing_evt_code),
      .mbt_ing_evt_seq          (mbt_ing_evt_seq),
      .mbt_ing_evt_data         (mbt_ing_evt_data),
      .mbt_lim_evt_valid        (mbt_lim_evt_valid),
      .mbt_lim_evt_code         (mbt_lim_evt_code),
      .mbt_lim_evt_seq          (mbt_lim_evt_seq),
      .mbt_lim_evt_data         (mbt_lim_evt_data),
      .mbt_chk_evt_valid        (mbt_chk_evt_valid),
      .mbt_chk_evt_code         (mbt_chk_evt_code),
      .mbt_chk_evt_seq          (mbt_chk_evt_seq),
      .mbt_chk_evt_data         (mbt_chk_evt_data),
      .mbt_glk_evt_valid        (mbt_glk_evt_valid),
      .mbt_glk_evt_code         (mbt_glk_evt_code),
      .mbt_glk_evt_seq          (mbt_glk_evt_seq),
      .mbt_glk_evt_data         (mbt_glk_evt_data),
      .mbt_ecg_state            (mbt_ecg_state),
      .mbt_ecg_set_valid        (mbt_ecg_set_valid),
      .mbt_ecg_hist_count       (mbt_ecg_hist_count),
      .mbt_ecg_last_rr          (mbt_ecg_last_rr),
      .mbt_ecg_mean             (mbt_ecg_mean),
      .mbt_ecg_r_count          (mbt_ecg_r_count),
      .mbt_ecg_r_accepted       (mbt_ecg_r_accepted),
      .mbt_ecg_edge_ignored     (mbt_ecg_edge_ignored),
      .mbt_ecg_suspend          (mbt_ecg_suspend),
      .mbt_ecg_evt_valid        (mbt_ecg_evt_valid),
      .mbt_ecg_evt_code         (mbt_ecg_evt_code),
      .mbt_ecg_evt_data         (mbt_ecg_evt_data)
  );

  // ==========================================================================
  // Sample path
  // ==========================================================================
  mbt_ing u_ing (
      .clk                 (mbt_clk),
      .rst_n               (mbt_rst_sync_n),
      .mbt_das_tvalid      (mbt_das_tvalid),
      .mbt_das_tready      (mbt_das_tready),
      .mbt_das_tdata       (mbt_das_tdata),
      .mbt_das_tlast       (mbt_das_tlast),
      .mbt_reg_enable      (mbt_reg_enable),
      .mbt_reg_cfg_nch     (mbt_reg_cfg_nch),
      .mbt_reg_cfg_nrg     (mbt_reg_cfg_nrg),
      .mbt_reg_gtab_req    (mbt_reg_gtab_req),
      .mbt_reg_gtab_we     (mbt_reg_gtab_we),
      .mbt_reg_gtab_addr   (mbt_reg_gtab_addr),
      .mbt_reg_gtab_wdata  (mbt_reg_gtab_wdata),
      .mbt_ing_gtab_rdata  (mbt_ing_gtab_rdata),
      .mbt_chk_view_timeout(mbt_chk_view_timeout),
      .mbt_ing_smp_valid   (mbt_ing_smp_valid),
      .mbt_ing_smp_kind    (mbt_ing_smp_kind),
      .mbt_ing_smp_data    (mbt_ing_smp_data),
      .mbt_ing_smp_ch      (mbt_ing_smp_ch),
      .mbt_ing_smp_rg      (mbt_ing_smp_rg),
      .mbt_ing_rec_valid   (mbt_ing_rec_valid),
      .mbt_ing_rec         (mbt_ing_rec),
      .mbt_ing_busy        (mbt_ing_busy),
      .mbt_ing_seq_next    (mbt_ing_seq_next),
      .mbt_ing_skip_end    (mbt_ing_skip_end),
      .mbt_ing_evt_valid   (mbt_ing_evt_valid),
      .mbt_ing_evt_code    (mbt_ing_evt_code),
      .mbt_ing_evt_seq     (mbt_ing_evt_seq),
      .mbt_ing_evt_data    (mbt_ing_evt_data)
  );

  mbt_log #(
      .BEAM_HARDENING_ON(BEAM_HARDENING_ON)
  ) u_log (
      .clk               (mbt_clk),
      .rst_n             (mbt_rst_sync_n),
      .mbt_reg_cfg_bhc_c1(mbt_reg_cfg_bhc_c1),
      .mbt_reg_cfg_bhc_c2(mbt_reg_cfg_bhc_c2),
      .mbt_reg_cfg_bhc_c3(mbt_reg_cfg_bhc_c3),
      .mbt_ing_smp_valid (mbt_ing_smp_valid),
      .mbt_ing_smp_kind  (mbt_ing_smp_kind),
      .mbt_ing_smp_data  (mbt_ing_smp_data),
      .mbt_ing_smp_ch    (mbt_ing_smp_ch),
      .mbt_ing_smp_rg    (mbt_ing_smp_rg),
      .mbt_log_smp_valid (mbt_log_smp_valid),
      .mbt_log_smp_kind  (mbt_log_smp_kind),
      .mbt_log_smp_p     (mbt_log_smp_p),
      .mbt_log_smp_ch    (mbt_log_smp_ch),
      .mbt_log_smp_rg    (mbt_log_smp_rg)
  );

  mbt_red u_red (
      .clk                  (mbt_clk),
      .rst_n                (mbt_rst_sync_n),
      .mbt_reg_cfg_nch      (mbt_reg_cfg_nch),
      .mbt_reg_cfg_nrg      (mbt_reg_cfg_nrg),
      .mbt_reg_cfg_helical  (mbt_reg_cfg_helical),
      .mbt_reg_cfg_lead_last(mbt_reg_cfg_lead_last),
      .mbt_log_smp_valid    (mbt_log_smp_valid),
      .mbt_log_smp_kind     (mbt_log_smp_kind),
      .mbt_log_smp_p        (mbt_log_smp_p),
      .mbt_log_smp_ch       (mbt_log_smp_ch),
      .mbt_log_smp_rg       (mbt_log_smp_rg),
      .mbt_red_valid        (mbt_red_valid),
      .mbt_red_metric       (mbt_red_metric)
  );

  // ==========================================================================
  // View path
  // ==========================================================================
  mbt_ang u_ang (
      .clk                  (mbt_clk),
      .rst_n                (mbt_rst_sync_n),
      .mbt_reg_cfg_load     (mbt_reg_cfg_load),
      .mbt_reg_cfg_nviews   (mbt_reg_cfg_nviews),
      .mbt_reg_cfg_lookahead(mbt_reg_cfg_lookahead),
      .mbt_reg_drv_nom_incr (mbt_reg_drv_nom_incr),
      .mbt_reg_commit_armed (mbt_reg_commit_armed),
      .mbt_ang_commit_slot  (mbt_ang_commit_slot),
      .mbt_ing_rec_valid    (mbt_ing_rec_valid),
      .mbt_ing_rec          (mbt_ing_rec),
      .mbt_ang_rec_valid    (mbt_ang_rec_valid),
      .mbt_ang_rec          (mbt_ang_rec)
  );

  mbt_zrf #(
      .ZREF_ON(ZREF_ON)
  ) u_zrf (
      .clk                  (mbt_clk),
      .rst_n                (mbt_rst_sync_n),
      .mbt_reg_cfg_load     (mbt_reg_cfg_load),
      .mbt_reg_cfg_lookahead(mbt_reg_cfg_lookahead),
      .mbt_reg_shd_z_origin (mbt_reg_shd_z_origin),
      .mbt_reg_shd_z_scale  (mbt_reg_shd_z_scale),
      .mbt_reg_ztab_req     (mbt_reg_ztab_req),
      .mbt_reg_ztab_we      (mbt_reg_ztab_we),
      .mbt_reg_ztab_addr    (mbt_reg_ztab_addr),
      .mbt_reg_ztab_wdata   (mbt_reg_ztab_wdata),
      .mbt_zrf_ztab_rdata   (mbt_zrf_ztab_rdata),
      .mbt_ang_rec_valid    (mbt_ang_rec_valid),
      .mbt_ang_rec          (mbt_ang_rec),
      .mbt_zrf_rec_valid    (mbt_zrf_rec_valid),
      .mbt_zrf_rec          (mbt_zrf_rec)
  );

  mbt_view_join u_join (
      .clk               (mbt_clk),
      .rst_n             (mbt_rst_sync_n),
      .mbt_zrf_rec_valid (mbt_zrf_rec_valid),
      .mbt_zrf_rec       (mbt_zrf_rec),
      .mbt_red_valid     (mbt_red_valid),
      .mbt_red_metric    (mbt_red_metric),
      .mbt_join_rec_valid(mbt_join_rec_valid),
      .mbt_join_rec      (mbt_join_rec)
  );

  mbt_fit #(
      .OPPOSITE_ON(OPPOSITE_ON)
  ) u_fit (
      .clk                      (mbt_clk),
      .rst_n                    (mbt_rst_sync_n),
      .mbt_reg_cfg_load         (mbt_reg_cfg_load),
      .mbt_reg_cfg_lookahead    (mbt_reg_cfg_lookahead),
      .mbt_reg_cfg_fit_det_floor(mbt_reg_cfg_fit_det_floor),
      .mbt_reg_drv_window       (mbt_reg_drv_window),
      .mbt_reg_shd_p_ref        (mbt_reg_shd_p_ref),
      .mbt_reg_shd_blend        (mbt_reg_shd_blend),
      .mbt_reg_shd_opp_weight   (mbt_reg_shd_opp_weight),
      .mbt_join_rec_valid       (mbt_join_rec_valid),
      .mbt_join_rec             (mbt_join_rec),
      .mbt_fit_rec_valid        (mbt_fit_rec_valid),
      .mbt_fit_rec              (mbt_fit_rec)
  );

  generate
    if (ECG_ON != 0) begin : g_ecg
      // Phase and weight of every record, read by the testbench only
      /* verilator lint_off UNUSEDSIGNAL */
      wire                   mbt_ecg_rec_valid;
      wire [MBT_PHASE_W-1:0] mbt_ecg_rec_phase;
      wire [  MBT_Q15_W-1:0] mbt_ecg_rec_weight;
      wire                   mbt_ecg_rec_gated;
      /* verilator lint_on UNUSEDSIGNAL */

      mbt_ecg u_ecg (
          .clk                    (mbt_clk),
          .rst_n                  (mbt_rst_sync_n),
          .mbt_ecg_trigger        (mbt_ecg_trigger),
          .mbt_reg_cfg_ecg_enable (mbt_reg_cfg_ecg_enable),
          .mbt_reg_cfg_ecg_mcode  (mbt_reg_cfg_ecg_mcode),
          .mbt_reg_cfg_ecg_tol    (mbt_reg_cfg_ecg_tol),
          .mbt_reg_cfg_ecg_refract(mbt_reg_cfg_ecg_refract),
          .mbt_reg_cfg_ecg_loss   (mbt_reg_cfg_ecg_loss),
          .mbt_reg_cfg_lookahead  (mbt_reg_cfg_lookahead),
          .mbt_reg_cfg_view_period(mbt_reg_cfg_view_period),
          .mbt_reg_cfg_load       (mbt_reg_cfg_load),
          .mbt_reg_shd_ecg_gate   (mbt_reg_shd_ecg_gate),
          .mbt_reg_shd_ecg_start  (mbt_reg_shd_ecg_start),
          .mbt_reg_shd_ecg_end    (mbt_reg_shd_ecg_end),
          .mbt_reg_shd_ecg_ramp   (mbt_reg_shd_ecg_ramp),
          .mbt_reg_shd_ecg_floor  (mbt_reg_shd_ecg_floor),
          .mbt_reg_drv_ecg_slope  (mbt_reg_drv_ecg_slope),
          .mbt_ang_rec_valid      (mbt_ang_rec_valid),
          .mbt_ang_rec            (mbt_ang_rec),
          .mbt_fit_rec_valid      (mbt_fit_rec_valid),
          .mbt_ecg_weight         (mbt_ecg_weight),
          .mbt_ecg_rec_valid      (mbt_ecg_rec_valid),
          .mbt_ecg_rec_phase      (mbt_ecg_rec_phase),
          .mbt_ecg_rec_weight     (mbt_ecg_rec_weight),
          .mbt_ecg_rec_gated      (mbt_ecg_rec_gated),
          .mbt_ecg_state          (mbt_ecg_state),
          .mbt_ecg_set_valid      (mbt_ecg_set_valid),
          .mbt_ecg_hist_count     (mbt_ecg_hist_count),
          .mbt_ecg_last_rr        (mbt_ecg_last_rr),
          .mbt_ecg_mean           (mbt_ecg_mean),
          .mbt_ecg_r_count        (mbt_ecg_r_count),
          .mbt_ecg_r_accepted     (mbt_ecg_r_accepted),
          .mbt_ecg_edge_ignored   (mbt_ecg_edge_ignored),
          .mbt_ecg_suspend        (mbt_ecg_suspend),
          .mbt_ecg_evt_valid      (mbt_ecg_evt_valid),
          .mbt_ecg_evt_code       (mbt_ecg_evt_code),
          .mbt_ecg_evt_data       (mbt_ecg_evt_data)
      );
    end else begin : g_no_ecg
      // The ECG registers read as zero in this build and are not used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire mbt_ecg_cfg_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign mbt_ecg_cfg_unused = mbt_reg_cfg_ecg_enable ^ (^mbt_reg_cfg_ecg_mcode) ^
          (^mbt_reg_cfg_ecg_tol) ^ (^mbt_reg_cfg_ecg_refract) ^ (^mbt_reg_cfg_ecg_loss) ^
          mbt_reg_shd_ecg_gate ^ (^mbt_reg_shd_ecg_start) ^ (^mbt_reg_shd_ecg_end) ^
          (^mbt_reg_shd_ecg_ramp) ^ (^mbt_reg_shd_ecg_floor) ^ (^mbt_reg_drv_ecg_slope);

      assign mbt_ecg_weight = MBT_Q15_ONE;
      assign mbt_ecg_state = MBT_ECG_ST_ACQUIRE;
      assign mbt_ecg_set_valid = 1'b0;
      assign mbt_ecg_hist_count = {MBT_ECG_COUNT_W{1'b0}};
      assign mbt_ecg_last_rr = {MBT_ECG_TIME_W{1'b0}};
      assign mbt_ecg_mean = {MBT_ECG_TIME_W{1'b0}};
      assign mbt_ecg_r_count = {MBT_ECG_TIME_W{1'b0}};
      assign mbt_ecg_r_accepted = 1'b0;
      assign mbt_ecg_edge_ignored = 1'b0;
      assign mbt_ecg_suspend = 1'b0;
      assign mbt_ecg_evt_valid = 1'b0;
      assign mbt_ecg_evt_code = MBT_EVT_NONE;
      assign mbt_ecg_evt_data = {MBT_EVT_DATA_W{1'b0}};
    end
  endgenerate

  mbt_mod #(
      .ORGAN_WINDOW_ON(ORGAN_WINDOW_ON)
  ) u_mod (
      .clk                    (mbt_clk),
      .rst_n                  (mbt_rst_sync_n),
      .mbt_reg_cfg_load       (mbt_reg_cfg_load),
      .mbt_reg_shd_ma_ref     (mbt_reg_shd_ma_ref),
      .mbt_reg_shd_gamma      (mbt_reg_shd_gamma),
      .mbt_reg_shd_p_ref      (mbt_reg_shd_p_ref),
      .mbt_reg_shd_organ_start(mbt_reg_shd_organ_start),
      .mbt_reg_shd_organ_width(mbt_reg_shd_organ_width),
      .mbt_reg_shd_organ_ramp (mbt_reg_shd_organ_ramp),
      .mbt_reg_shd_organ_floor(mbt_reg_shd_organ_floor),
      .mbt_fit_rec_valid      (mbt_fit_rec_valid),
      .mbt_fit_rec            (mbt_fit_rec),
      .mbt_ecg_weight         (mbt_ecg_weight),
      .mbt_mod_rec_valid      (mbt_mod_rec_valid),
      .mbt_mod_rec            (mbt_mod_rec)
  );

  mbt_lim u_lim (
      .clk                    (mbt_clk),
      .rst_n                  (mbt_rst_sync_n),
      .mbt_reg_enable         (mbt_reg_enable),
      .mbt_reg_cfg_load       (mbt_reg_cfg_load),
      .mbt_reg_hist_clear     (mbt_reg_hist_clear),
      .mbt_reg_heat_init      (mbt_reg_heat_init),
      .mbt_reg_cfg_nviews     (mbt_reg_cfg_nviews),
      .mbt_reg_cfg_view_period(mbt_reg_cfg_view_period),
      .mbt_reg_cfg_kv         (mbt_reg_cfg_kv),
      .mbt_reg_cfg_ma_min     (mbt_reg_cfg_ma_min),
      .mbt_reg_cfg_ma_max     (mbt_reg_cfg_ma_max),
      .mbt_reg_cfg_heat_kcool (mbt_reg_cfg_heat_kcool),
      .mbt_reg_cfg_heat_kheat (mbt_reg_cfg_heat_kheat),
      .mbt_reg_cfg_heat_shift (mbt_reg_cfg_heat_shift),
      .mbt_reg_cfg_heat_init  (mbt_reg_cfg_heat_init),
      .mbt_reg_shd_slew_up    (mbt_reg_shd_slew_up),
      .mbt_reg_shd_slew_down  (mbt_reg_shd_slew_down),
      .mbt_reg_shd_heat_limit (mbt_reg_shd_heat_limit),
      .mbt_reg_shd_budget     (mbt_reg_shd_budget),
      .mbt_reg_shd_fallback   (mbt_reg_shd_fallback),
      .mbt_reg_drv_pcap_ma    (mbt_reg_drv_pcap_ma),
      .mbt_reg_drv_heat_recip (mbt_reg_drv_heat_recip),
      .mbt_chk_safe           (mbt_chk_safe),
      .mbt_chk_fin_valid      (mbt_chk_fin_valid),
      .mbt_chk_fin_ma         (mbt_chk_fin_ma),
      .mbt_mod_rec_valid      (mbt_mod_rec_valid),
      .mbt_mod_rec            (mbt_mod_rec),
      .mbt_lim_rec_valid      (mbt_lim_rec_valid),
      .mbt_lim_rec            (mbt_lim_rec),
      .mbt_lim_heat           (mbt_lim_heat),
      .mbt_lim_evt_valid      (mbt_lim_evt_valid),
      .mbt_lim_evt_code       (mbt_lim_evt_code),
      .mbt_lim_evt_seq        (mbt_lim_evt_seq),
      .mbt_lim_evt_data       (mbt_lim_evt_data)
  );

  mbt_chk u_chk (
      .clk                    (mbt_clk),
      .rst_n                  (mbt_rst_sync_n),
      .mbt_reg_enable         (mbt_reg_enable),
      .mbt_reg_cfg_load       (mbt_reg_cfg_load),
      .mbt_reg_hist_clear     (mbt_reg_hist_clear),
      .mbt_reg_heat_init      (mbt_reg_heat_init),
      .mbt_reg_safe_clear     (mbt_reg_safe_clear),
      .mbt_reg_cfg_nviews     (mbt_reg_cfg_nviews),
      .mbt_reg_cfg_view_period(mbt_reg_cfg_view_period),
      .mbt_reg_cfg_kv         (mbt_reg_cfg_kv),
      .mbt_reg_cfg_ma_min     (mbt_reg_cfg_ma_min),
      .mbt_reg_cfg_ma_max     (mbt_reg_cfg_ma_max),
      .mbt_reg_cfg_heat_kcool (mbt_reg_cfg_heat_kcool),
      .mbt_reg_cfg_heat_kheat (mbt_reg_cfg_heat_kheat),
      .mbt_reg_cfg_heat_shift (mbt_reg_cfg_heat_shift),
      .mbt_reg_cfg_heat_init  (mbt_reg_cfg_heat_init),
      .mbt_reg_shd_slew_up    (mbt_reg_shd_slew_up),
      .mbt_reg_shd_slew_down  (mbt_reg_shd_slew_down),
      .mbt_reg_shd_power_cap  (mbt_reg_shd_power_cap),
      .mbt_reg_shd_heat_limit (mbt_reg_shd_heat_limit),
      .mbt_reg_shd_budget     (mbt_reg_shd_budget),
      .mbt_reg_shd_fallback   (mbt_reg_shd_fallback),
      .mbt_reg_drv_heat_recip (mbt_reg_drv_heat_recip),
      .mbt_ing_rec_valid      (mbt_ing_rec_valid),
      .mbt_ing_rec            (mbt_ing_rec),
      .mbt_ing_skip_end       (mbt_ing_skip_end),
      .mbt_ing_busy           (mbt_ing_busy),
      .mbt_glk_cause          (mbt_glk_cause),
      .mbt_mod_rec_valid      (mbt_mod_rec_valid),
      .mbt_lim_rec_valid      (mbt_lim_rec_valid),
      .mbt_lim_rec            (mbt_lim_rec),
      .mbt_chk_rec_valid      (mbt_chk_rec_valid),
      .mbt_chk_rec            (mbt_chk_rec),
      .mbt_chk_fin_valid      (mbt_chk_fin_valid),
      .mbt_chk_fin_ma         (mbt_chk_fin_ma),
      .mbt_chk_safe           (mbt_chk_safe),
      .mbt_chk_fallback       (mbt_chk_fallback),
      .mbt_chk_cause          (mbt_chk_cause),
      .mbt_chk_view_timeout   (mbt_chk_view_timeout),
      .mbt_chk_heat           (mbt_chk_heat),
      .mbt_chk_evt_valid      (mbt_chk_evt_valid),
      .mbt_chk_evt_code       (mbt_chk_evt_code),
      .mbt_chk_evt_seq        (mbt_chk_evt_seq),
      .mbt_chk_evt_data       (mbt_chk_evt_data)
  );

  mbt_glk #(
      .READBACK_ON(READBACK_ON)
  ) u_glk (
      .clk                     (mbt_clk),
      .rst_n                   (mbt_rst_sync_n),
      .mbt_reg_cfg_load        (mbt_reg_cfg_load),
      .mbt_reg_cfg_ack_deadline(mbt_reg_cfg_ack_deadline),
      .mbt_reg_cfg_loop_latency(mbt_reg_cfg_loop_latency),
      .mbt_reg_shd_rb_tol      (mbt_reg_shd_rb_tol),
      .mbt_reg_shd_rb_count    (mbt_reg_shd_rb_count),
      .mbt_chk_safe            (mbt_chk_safe),
      .mbt_chk_fallback        (mbt_chk_fallback),
      .mbt_chk_rec_valid       (mbt_chk_rec_valid),
      .mbt_chk_rec             (mbt_chk_rec),
      .mbt_cmd_tvalid          (mbt_cmd_tvalid),
      .mbt_cmd_tready          (mbt_cmd_tready),
      .mbt_cmd_tdata           (mbt_cmd_tdata),
      .mbt_cmd_tlast           (mbt_cmd_tlast),
      .mbt_rb_tvalid           (mbt_rb_tvalid),
      .mbt_rb_tready           (mbt_rb_tready),
      .mbt_rb_tdata            (mbt_rb_tdata),
      .mbt_rb_tuser            (mbt_rb_tuser),
      .mbt_glk_cause           (mbt_glk_cause),
      .mbt_glk_commit_done     (mbt_glk_commit_done),
      .mbt_glk_seq_next        (mbt_glk_seq_next),
      .mbt_glk_frame_new_offer (mbt_glk_frame_new_offer),
      .mbt_glk_resend_offer    (mbt_glk_resend_offer),
      .mbt_glk_ack_late        (mbt_glk_ack_late),
      .mbt_glk_ack_unknown     (mbt_glk_ack_unknown),
      .mbt_glk_rb_mismatch     (mbt_glk_rb_mismatch),
      .mbt_glk_evt_valid       (mbt_glk_evt_valid),
      .mbt_glk_evt_code        (mbt_glk_evt_code),
      .mbt_glk_evt_seq         (mbt_glk_evt_seq),
      .mbt_glk_evt_data        (mbt_glk_evt_data)
  );

  assign mbt_safe_state = mbt_chk_safe;

endmodule
