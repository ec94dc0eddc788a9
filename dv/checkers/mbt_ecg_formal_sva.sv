// ============================================================================
// mbt_ecg_formal_sva.sv : ECG SUSPENDED rules and weight queue order
// ============================================================================

module mbt_ecg_formal_sva (
    clk,
    rst_n,
    mbt_reg_cfg_ecg_enable,
    mbt_reg_cfg_ecg_loss,
    mbt_fit_rec_valid,
    mbt_ecg_weight,
    mbt_ecg_rec_valid,
    mbt_ecg_rec_weight,
    mbt_ecg_state,
    mbt_ecg_mean,
    mbt_ecg_r_accepted,
    mbt_ecg_evt_valid,
    mbt_ecg_evt_code,
    mbt_ecg_evt_data,
    mbt_ecg_timer_a,
    mbt_ecg_timer_t,
    mbt_ecg_set_switch,
    mbt_ecg_set_l1,
    mbt_ecg_set_h1,
    mbt_ecg_set_l2,
    mbt_ecg_set_h2,
    mbt_ecg_hist_add,
    mbt_ecg_hist_clear
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic mbt_reg_cfg_ecg_enable;
  input logic [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_loss;
  input logic mbt_fit_rec_valid;
  input logic [MBT_Q15_W-1:0] mbt_ecg_weight;
  input logic mbt_ecg_rec_valid;
  input logic [MBT_Q15_W-1:0] mbt_ecg_rec_weight;
  input logic [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_mean;
  input logic mbt_ecg_r_accepted;
  input logic mbt_ecg_evt_valid;
  input logic [MBT_EVT_CODE_W-1:0] mbt_ecg_evt_code;
  input logic [MBT_EVT_DATA_W-1:0] mbt_ecg_evt_data;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_timer_a;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_timer_t;
  input logic mbt_ecg_set_switch;
  input logic [MBT_ECG_THR_W-1:0] mbt_ecg_set_l1;
  input logic [MBT_ECG_THR_W-1:0] mbt_ecg_set_h1;
  input logic [MBT_ECG_THR_W-1:0] mbt_ecg_set_l2;
  input logic [MBT_ECG_THR_W-1:0] mbt_ecg_set_h2;
  input logic mbt_ecg_hist_add;
  input logic mbt_ecg_hist_clear;

  localparam logic [MBT_ECG_TIME_W-1:0] DATA30_MAX = 32'h3FFF_FFFF;
  localparam int DEPTH = MBT_ECG_QUEUE_DEPTH;

  // ==========================================================================
  // SUSPENDED decision
  // ==========================================================================
  // The window tests and crossings of cycle c are kept for cycle c + 1, in
  // which the pulse shows whether an R wave was accepted in c.
  logic [MBT_ECG_THR_W-1:0] t_wide;
  logic                     above_loss;
  logic                     above_h2;
  logic                     above_loss_prev;
  logic                     above_h2_prev;
  logic                     decided;
  logic                     in_window_q;
  logic                     below_l1_q;
  logic                     cross_loss_q;
  logic                     cross_h2_q;
  logic                     switch_q;
  logic                     add_q;
  logic                     clear_q;
  logic [MBT_ECG_TIME_W-1:0] mean_q;
  logic [MBT_ECG_TIME_W-1:0] t_next_q;
  logic [              29:0] t_data_q;
  logic [              29:0] a_data_q;

  assign t_wide     = {2'b00, mbt_ecg_timer_t};
  assign above_loss = mbt_ecg_timer_a > mbt_reg_cfg_ecg_loss;
  assign above_h2   = t_wide > mbt_ecg_set_h2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_loss_prev <= 1'b0;
      above_h2_prev   <= 1'b0;
      decided         <= 1'b0;
    end else begin
      above_loss_prev <= mbt_reg_cfg_ecg_enable && above_loss;
      above_h2_prev   <= mbt_reg_cfg_ecg_enable && above_h2;
      decided         <= mbt_reg_cfg_ecg_enable && mbt_ecg_state == MBT_ECG_ST_SUSPENDED;
    end
  end

  always_ff @(posedge clk) begin
    in_window_q  <= (t_wide >= mbt_ecg_set_l1 && t_wide <= mbt_ecg_set_h1) ||
        (t_wide >= mbt_ecg_set_l2 && t_wide <= mbt_ecg_set_h2);
    below_l1_q   <= t_wide < mbt_ecg_set_l1;
    cross_loss_q <= above_loss && !above_loss_prev;
    cross_h2_q   <= above_h2 && !above_h2_prev;
    switch_q     <= mbt_ecg_set_switch;
    add_q        <= mbt_ecg_hist_add;
    clear_q      <= mbt_ecg_hist_clear;
    mean_q       <= mbt_ecg_mean;
    t_next_q     <= (mbt_ecg_timer_t == '1) ? mbt_ecg_timer_t : mbt_ecg_timer_t + 1;
    t_data_q     <= (mbt_ecg_timer_t > DATA30_MAX) ? DATA30_MAX[29:0] : mbt_ecg_timer_t[29:0];
    a_data_q     <= (mbt_ecg_timer_a > DATA30_MAX) ? DATA30_MAX[29:0] : mbt_ecg_timer_a[29:0];
  end

  logic row_return;
  logic row_absorb;
  logic row_clear_r;
  logic row_loss;
  logic row_passed;
  logic row_stay;

  assign row_return  = decided && mbt_ecg_r_accepted && in_window_q;
  assign row_absorb  = decided && mbt_ecg_r_accepted && !in_window_q && below_l1_q;
  assign row_clear_r = decided && mbt_ecg_r_accepted && !in_window_q && !below_l1_q;
  assign row_loss    = decided && !mbt_ecg_r_accepted && cross_loss_q;
  assign row_passed  = decided && !mbt_ecg_r_accepted && !cross_loss_q && cross_h2_q;
  assign row_stay    = decided && !mbt_ecg_r_accepted && !cross_loss_q && !cross_h2_q;

  a_susp_no_add :
  assert property (@(posedge clk) disable iff (!rst_n) decided |-> !add_q)
  else $error("interval ending in SUSPENDED entered the history");

  a_susp_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_return |-> mbt_ecg_state == MBT_ECG_ST_GATING && !clear_q && mbt_ecg_timer_t == 1 &&
      mbt_ecg_evt_valid && mbt_ecg_evt_code == MBT_EVT_ECG_GATING &&
      (switch_q || mbt_ecg_evt_data == mean_q))
  else $error("R wave within (1 +/- tol) or (2 +/- tol) of the mean did not return to GATING");

  a_susp_absorb :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_absorb |-> mbt_ecg_state == MBT_ECG_ST_SUSPENDED && !clear_q && !mbt_ecg_evt_valid &&
      mbt_ecg_timer_t == t_next_q)
  else $error("R wave below (1 - tol) of the mean not absorbed");

  a_susp_clear_r :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_clear_r |-> mbt_ecg_state == MBT_ECG_ST_ACQUIRE && clear_q && mbt_ecg_evt_valid &&
      mbt_ecg_evt_code == MBT_EVT_ECG_CLEAR && mbt_ecg_evt_data == {MBT_ECG_CLR_RWAVE, t_data_q})
  else $error("R wave outside the windows did not clear the history");

  a_susp_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_loss |-> mbt_ecg_state == MBT_ECG_ST_ACQUIRE && clear_q && mbt_ecg_evt_valid &&
      mbt_ecg_evt_code == MBT_EVT_ECG_CLEAR && mbt_ecg_evt_data == {MBT_ECG_CLR_LOSS, a_data_q})
  else $error("loss in SUSPENDED did not clear the history with reason 0");

  a_susp_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_passed |-> mbt_ecg_state == MBT_ECG_ST_ACQUIRE && clear_q && mbt_ecg_evt_valid &&
      mbt_ecg_evt_code == MBT_EVT_ECG_CLEAR && mbt_ecg_evt_data == {MBT_ECG_CLR_PASSED, t_data_q})
  else $error("T passing (2 + tol) of the mean did not clear the history with reason 2");

  a_susp_stay :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_stay |-> mbt_ecg_state == MBT_ECG_ST_SUSPENDED && !clear_q && !mbt_ecg_evt_valid)
  else $error("SUSPENDED left without an R wave or a crossing");

  // ==========================================================================
  // Weight queue order
  // ==========================================================================
  // A model of the queue keeps the weight of every record from its push to
  // its pop, and fit's record takes the weight of its own record.
  logic [MBT_Q15_W-1:0] model_weight[DEPTH];
  int unsigned          model_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= 0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        if (mbt_fit_rec_valid && model_count != 0) begin
          model_weight[k] <= (k + 1 < DEPTH) ? model_weight[k+1] : model_weight[k];
        end
        if (mbt_ecg_rec_valid && k == model_count - ((mbt_fit_rec_valid && model_count != 0) ? 1 : 0)) begin
          model_weight[k] <= mbt_ecg_rec_weight;
        end
      end
      model_count <= model_count + (mbt_ecg_rec_valid ? 1 : 0) -
          ((mbt_fit_rec_valid && model_count != 0) ? 1 : 0);
    end
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid && model_count != 0 |-> mbt_ecg_weight == model_weight[0])
  else $error("weight at the queue head is not the weight of the record popped");

endmodule

bind mbt_ecg mbt_ecg_formal_sva u_mbt_ecg_formal_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mbt_reg_cfg_ecg_enable(mbt_reg_cfg_ecg_enable),
    .mbt_reg_cfg_ecg_loss  (mbt_reg_cfg_ecg_loss),
    .mbt_fit_rec_valid     (mbt_fit_rec_valid),
    .mbt_ecg_weight        (mbt_ecg_weight),
    .mbt_ecg_rec_valid     (mbt_ecg_rec_valid),
    .mbt_ecg_rec_weight    (mbt_ecg_rec_weight),
    .mbt_ecg_state         (mbt_ecg_state),
    .mbt_ecg_mean          (mbt_ecg_mean),
    .mbt_ecg_r_accepted    (mbt_ecg_r_accepted),
    .mbt_ecg_evt_valid     (mbt_ecg_evt_valid),
    .mbt_ecg_evt_code      (mbt_ecg_evt_code),
    .mbt_ecg_evt_data      (mbt_ecg_evt_data),
    .mbt_ecg_timer_a       (mbt_ecg_timer_a),
    .mbt_ecg_timer_t       (u_rr.mbt_ecg_timer_t),
    .mbt_ecg_set_switch    (mbt_ecg_set_switch),
    .mbt_ecg_set_l1        (mbt_ecg_set_l1),
    .mbt_ecg_set_h1        (mbt_ecg_set_h1),
    .mbt_ecg_set_l2        (mbt_ecg_set_l2),
    .mbt_ecg_set_h2        (mbt_ecg_set_h2),
    .mbt_ecg_hist_add      (mbt_ecg_hist_add),
    .mbt_ecg_hist_clear    (mbt_ecg_hist_clear)
);
