// ============================================================================
// mbt_ecg.v : ECG gating unit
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

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  // Only the commit flag of the record is read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MBT_REC_W-1:0] mbt_ang_rec;
  /* verilator lint_on UNUSEDSIGNAL */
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

  localparam QUEUE_COUNT_W = 4;

  // ==========================================================================
  // Trigger
  // ==========================================================================
  wire mbt_ecg_edge;

  mbt_ecg_trig u_trig (
      .clk            (clk),
      .rst_n          (rst_n),
      .mbt_ecg_trigger(mbt_ecg_trigger),
      .mbt_ecg_edge   (mbt_ecg_edge)
  );

  // ==========================================================================
  // Timers and states
  // ==========================================================================
  wire                      mbt_ecg_set_switch;
  wire [MBT_ECG_TIME_W-1:0] mbt_ecg_set_next_mean;
  wire [MBT_ECG_TIME_W-1:0] mbt_ecg_set_mean;
  wire [ MBT_ECG_THR_W-1:0] mbt_ecg_set_l1;
  wire [ MBT_ECG_THR_W-1:0] mbt_ecg_set_h1;
  wire [ MBT_ECG_THR_W-1:0] mbt_ecg_set_l2;
  wire [ MBT_ECG_THR_W-1:0] mbt_ecg_set_h2;
  wire                      mbt_ecg_hist_clear;
  wire                      mbt_ecg_hist_add;
  wire [MBT_ECG_TIME_W-1:0] mbt_ecg_hist_value;
  wire [MBT_ECG_TIME_W-1:0] mbt_ecg_timer_a;

  mbt_ecg_rr u_rr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_ecg_enable (mbt_reg_cfg_ecg_enable),
      .mbt_reg_cfg_ecg_refract(mbt_reg_cfg_ecg_refract),
      .mbt_reg_cfg_ecg_loss   (mbt_reg_cfg_ecg_loss),
      .mbt_ecg_edge           (mbt_ecg_edge),
      .mbt_ecg_set_switch     (mbt_ecg_set_switch),
      .mbt_ecg_set_next_mean  (mbt_ecg_set_next_mean),
      .mbt_ecg_set_mean       (mbt_ecg_set_mean),
      .mbt_ecg_set_l1         (mbt_ecg_set_l1),
      .mbt_ecg_set_h1         (mbt_ecg_set_h1),
      .mbt_ecg_set_l2         (mbt_ecg_set_l2),
      .mbt_ecg_set_h2         (mbt_ecg_set_h2),
      .mbt_ecg_hist_clear     (mbt_ecg_hist_clear),
      .mbt_ecg_hist_add       (mbt_ecg_hist_add),
      .mbt_ecg_hist_value     (mbt_ecg_hist_value),
      .mbt_ecg_timer_a        (mbt_ecg_timer_a),
      .mbt_ecg_state          (mbt_ecg_state),
      .mbt_ecg_last_rr        (mbt_ecg_last_rr),
      .mbt_ecg_r_count        (mbt_ecg_r_count),
      .mbt_ecg_r_accepted     (mbt_ecg_r_accepted),
      .mbt_ecg_edge_ignored   (mbt_ecg_edge_ignored),
      .mbt_ecg_suspend        (mbt_ecg_suspend),
      .mbt_ecg_evt_valid      (mbt_ecg_evt_valid),
      .mbt_ecg_evt_code       (mbt_ecg_evt_code),
      .mbt_ecg_evt_data       (mbt_ecg_evt_data)
  );

  // ==========================================================================
  // History and set
  // ==========================================================================
  wire                       mbt_ecg_hist_start;
  wire [  MBT_ECG_SUM_W-1:0] mbt_ecg_hist_sum;
  wire [ MBT_ECG_LEAD_W-1:0] mbt_ecg_set_lead;
  wire [MBT_ECG_RECIP_W-1:0] mbt_ecg_set_recip;
  wire                       mbt_ecg_set_drop;

  assign mbt_ecg_set_drop = !mbt_reg_cfg_ecg_enable;

  mbt_ecg_hist u_hist (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_ecg_mcode(mbt_reg_cfg_ecg_mcode),
      .mbt_ecg_hist_clear   (mbt_ecg_hist_clear),
      .mbt_ecg_hist_add     (mbt_ecg_hist_add),
      .mbt_ecg_hist_value   (mbt_ecg_hist_value),
      .mbt_ecg_hist_count   (mbt_ecg_hist_count),
      .mbt_ecg_hist_sum     (mbt_ecg_hist_sum),
      .mbt_ecg_hist_start   (mbt_ecg_hist_start)
  );

  mbt_ecg_set u_set (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_ecg_mcode(mbt_reg_cfg_ecg_mcode),
      .mbt_reg_cfg_ecg_tol  (mbt_reg_cfg_ecg_tol),
      .mbt_ecg_set_drop     (mbt_ecg_set_drop),
      .mbt_ecg_set_abort    (mbt_ecg_hist_clear),
      .mbt_ecg_hist_start   (mbt_ecg_hist_start),
      .mbt_ecg_hist_sum     (mbt_ecg_hist_sum),
      .mbt_ecg_set_switch   (mbt_ecg_set_switch),
      .mbt_ecg_set_next_mean(mbt_ecg_set_next_mean),
      .mbt_ecg_set_valid    (mbt_ecg_set_valid),
      .mbt_ecg_set_mean     (mbt_ecg_set_mean),
      .mbt_ecg_set_lead     (mbt_ecg_set_lead),
      .mbt_ecg_set_recip    (mbt_ecg_set_recip),
      .mbt_ecg_set_l1       (mbt_ecg_set_l1),
      .mbt_ecg_set_h1       (mbt_ecg_set_h1),
      .mbt_ecg_set_l2       (mbt_ecg_set_l2),
      .mbt_ecg_set_h2       (mbt_ecg_set_h2)
  );

  assign mbt_ecg_mean = mbt_ecg_set_mean;

  // ==========================================================================
  // Phase and weight of each record
  // ==========================================================================
  mbt_ecg_phase u_phase (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_ecg_enable (mbt_reg_cfg_ecg_enable),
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
      .mbt_ecg_rec_commit     (mbt_ang_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT]),
      .mbt_ecg_state          (mbt_ecg_state),
      .mbt_ecg_timer_a        (mbt_ecg_timer_a),
      .mbt_ecg_set_recip      (mbt_ecg_set_recip),
      .mbt_ecg_set_lead       (mbt_ecg_set_lead),
      .mbt_ecg_rec_valid      (mbt_ecg_rec_valid),
      .mbt_ecg_rec_phase      (mbt_ecg_rec_phase),
      .mbt_ecg_rec_weight     (mbt_ecg_rec_weight),
      .mbt_ecg_rec_gated      (mbt_ecg_rec_gated)
  );

  // ==========================================================================
  // Weight queue
  // ==========================================================================
  // An empty queue shows 1.0 rather than a stale entry, so modulation can
  // never take a reduced weight that no record owns.
  wire [    MBT_Q15_W-1:0] mbt_ecg_queue_head;
  wire                     mbt_ecg_queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     mbt_ecg_queue_full;
  wire [QUEUE_COUNT_W-1:0] mbt_ecg_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mbt_fifo #(
      .WIDTH  (MBT_Q15_W),
      .DEPTH  (MBT_ECG_QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mbt_ecg_rec_valid),
      .push_data(mbt_ecg_rec_weight),
      .pop      (mbt_fit_rec_valid),
      .pop_data (mbt_ecg_queue_head),
      .empty    (mbt_ecg_queue_empty),
      .full     (mbt_ecg_queue_full),
      .count    (mbt_ecg_queue_count)
  );

  assign mbt_ecg_weight = mbt_ecg_queue_empty ? MBT_Q15_ONE : mbt_ecg_queue_head;

endmodule
