// ============================================================================
// mbt_ecg_cov.sv : ECG gating state and weight cover points
// ============================================================================

module mbt_ecg_rr_cov (
    clk,
    rst_n,
    mbt_ecg_enable,
    mbt_reg_cfg_ecg_refract,
    mbt_ecg_state,
    mbt_ecg_accept,
    mbt_ecg_ignore,
    mbt_ecg_below_l1,
    mbt_ecg_above_h1,
    mbt_ecg_in_second,
    mbt_ecg_cross_h1,
    mbt_ecg_cross_h2,
    mbt_ecg_cross_loss,
    mbt_ecg_set_switch,
    mbt_ecg_set_mean,
    mbt_ecg_set_next_mean,
    mbt_ecg_timer_a
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic mbt_ecg_enable;
  input logic [MBT_ECG_TIME_W-1:0] mbt_reg_cfg_ecg_refract;
  input logic [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  input logic mbt_ecg_accept;
  input logic mbt_ecg_ignore;
  input logic mbt_ecg_below_l1;
  input logic mbt_ecg_above_h1;
  input logic mbt_ecg_in_second;
  input logic mbt_ecg_cross_h1;
  input logic mbt_ecg_cross_h2;
  input logic mbt_ecg_cross_loss;
  input logic mbt_ecg_set_switch;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_set_mean;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_set_next_mean;
  input logic [MBT_ECG_TIME_W-1:0] mbt_ecg_timer_a;

  // ==========================================================================
  // Decisions of the state table
  // ==========================================================================
  logic r_wave;
  logic crossing;
  logic in_acquire;
  logic in_gating;
  logic in_suspended;
  logic early;
  logic late;
  logic return_one;
  logic return_two;
  logic absorbed;
  logic clear_r_wave;
  logic passed_h2;
  logic late_crossing;

  assign r_wave        = mbt_ecg_enable && mbt_ecg_accept;
  assign crossing      = mbt_ecg_enable && !mbt_ecg_accept && !mbt_ecg_cross_loss;
  assign in_acquire    = mbt_ecg_state == MBT_ECG_ST_ACQUIRE;
  assign in_gating     = mbt_ecg_state == MBT_ECG_ST_GATING;
  assign in_suspended  = mbt_ecg_state == MBT_ECG_ST_SUSPENDED;

  assign early         = r_wave && in_gating && mbt_ecg_below_l1;
  assign late          = r_wave && in_gating && mbt_ecg_above_h1;
  assign late_crossing = crossing && in_gating && mbt_ecg_cross_h1;
  assign return_one    = r_wave && in_suspended && !mbt_ecg_below_l1 && !mbt_ecg_above_h1;
  assign return_two    = r_wave && in_suspended && mbt_ecg_in_second;
  assign absorbed      = r_wave && in_suspended && mbt_ecg_below_l1;
  assign clear_r_wave  = r_wave && in_suspended && mbt_ecg_above_h1 && !mbt_ecg_in_second;
  assign passed_h2     = crossing && in_suspended && mbt_ecg_cross_h2;

  // ==========================================================================
  // Arrhythmia classes
  // ==========================================================================
  // An early R wave less than twice the refractory time after the R wave
  // before it counts as a glitch, a later one as an interpolated beat. The
  // class is taken at the R wave that follows it in SUSPENDED.
  logic                      after_early;
  logic                      after_missed;
  logic                      early_glitch;
  logic                      relearn;
  logic [MBT_ECG_TIME_W-1:0] mean_before;
  logic [  MBT_ECG_TIME_W:0] glitch_limit;

  assign glitch_limit = {mbt_reg_cfg_ecg_refract, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_early  <= 1'b0;
      after_missed <= 1'b0;
      early_glitch <= 1'b0;
      relearn      <= 1'b0;
      mean_before  <= '0;
    end else if (!mbt_ecg_enable) begin
      after_early  <= 1'b0;
      after_missed <= 1'b0;
      relearn      <= 1'b0;
    end else begin
      if (early) begin
        after_early  <= 1'b1;
        early_glitch <= {1'b0, mbt_ecg_timer_a} < glitch_limit;
      end else if (r_wave || mbt_ecg_cross_loss) begin
        after_early <= 1'b0;
      end
      if (late_crossing) begin
        after_missed <= 1'b1;
      end else if (r_wave || mbt_ecg_cross_loss) begin
        after_missed <= 1'b0;
      end
      if (clear_r_wave || passed_h2) begin
        relearn     <= 1'b1;
        mean_before <= mbt_ecg_set_mean;
      end else if (crossing && in_acquire && mbt_ecg_set_switch) begin
        relearn <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_acquire_to_gating :
  cover property (@(posedge clk) disable iff (!rst_n) crossing && in_acquire && mbt_ecg_set_switch);
  c_gating_early :
  cover property (@(posedge clk) disable iff (!rst_n) early);
  c_gating_late_r_wave :
  cover property (@(posedge clk) disable iff (!rst_n) late);
  c_gating_late_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) late_crossing);
  c_return_one :
  cover property (@(posedge clk) disable iff (!rst_n) return_one);
  c_return_two :
  cover property (@(posedge clk) disable iff (!rst_n) return_two);
  c_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) absorbed);
  c_clear_r_wave :
  cover property (@(posedge clk) disable iff (!rst_n) clear_r_wave);
  c_clear_passed_h2 :
  cover property (@(posedge clk) disable iff (!rst_n) passed_h2);
  c_loss_acquire :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_enable && !mbt_ecg_accept && mbt_ecg_cross_loss && in_acquire);
  c_loss_gating :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_enable && !mbt_ecg_accept && mbt_ecg_cross_loss && in_gating);
  c_loss_suspended :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_enable && !mbt_ecg_accept && mbt_ecg_cross_loss && in_suspended);
  c_loss_passed_h2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_enable && !mbt_ecg_accept && mbt_ecg_cross_loss && in_suspended &&
      mbt_ecg_cross_h2);
  c_edge_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_ecg_ignore);

  c_premature_pause :
  cover property (@(posedge clk) disable iff (!rst_n) after_early && return_two);
  c_interpolated :
  cover property (@(posedge clk) disable iff (!rst_n) after_early && !early_glitch && return_one);
  c_glitch :
  cover property (@(posedge clk) disable iff (!rst_n) after_early && early_glitch && return_one);
  c_missed_beat :
  cover property (@(posedge clk) disable iff (!rst_n) after_missed && return_two);
  c_rate_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      relearn && crossing && in_acquire && mbt_ecg_set_switch &&
      mbt_ecg_set_next_mean != mean_before);

endmodule

bind mbt_ecg_rr mbt_ecg_rr_cov u_mbt_ecg_rr_cov (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .mbt_ecg_enable         (mbt_ecg_enable),
    .mbt_reg_cfg_ecg_refract(mbt_reg_cfg_ecg_refract),
    .mbt_ecg_state          (mbt_ecg_state),
    .mbt_ecg_accept         (mbt_ecg_accept),
    .mbt_ecg_ignore         (mbt_ecg_ignore),
    .mbt_ecg_below_l1       (mbt_ecg_below_l1),
    .mbt_ecg_above_h1       (mbt_ecg_above_h1),
    .mbt_ecg_in_second      (mbt_ecg_in_second),
    .mbt_ecg_cross_h1       (mbt_ecg_cross_h1),
    .mbt_ecg_cross_h2       (mbt_ecg_cross_h2),
    .mbt_ecg_cross_loss     (mbt_ecg_cross_loss),
    .mbt_ecg_set_switch     (mbt_ecg_set_switch),
    .mbt_ecg_set_mean       (mbt_ecg_set_mean),
    .mbt_ecg_set_next_mean  (mbt_ecg_set_next_mean),
    .mbt_ecg_timer_a        (mbt_ecg_timer_a)
);

module mbt_ecg_phase_cov (
    clk,
    rst_n,
    mbt_ecg_weigh,
    mbt_ecg_gated_s1,
    mbt_ecg_start_s1,
    mbt_ecg_end_s1,
    mbt_ecg_ramp_s1,
    mbt_ecg_floor_s1,
    mbt_ecg_inside_s6,
    mbt_ecg_near_s7,
    mbt_ecg_at_floor,
    mbt_ecg_drop,
    mbt_ecg_after_wide,
    mbt_ecg_before_wide
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic mbt_ecg_weigh;
  input logic mbt_ecg_gated_s1;
  input logic [MBT_PHASE_W-1:0] mbt_ecg_start_s1;
  input logic [MBT_PHASE_W-1:0] mbt_ecg_end_s1;
  input logic [MBT_PHASE_W-1:0] mbt_ecg_ramp_s1;
  input logic [MBT_Q15_W-1:0] mbt_ecg_floor_s1;
  input logic mbt_ecg_inside_s6;
  input logic mbt_ecg_near_s7;
  input logic mbt_ecg_at_floor;
  input logic [32:0] mbt_ecg_drop;
  input logic [MBT_ECG_DIST_W-1:0] mbt_ecg_after_wide;
  input logic [MBT_ECG_DIST_W-1:0] mbt_ecg_before_wide;

  // ==========================================================================
  // Record in its weight stage
  // ==========================================================================
  logic outside;
  logic clamped;
  logic on_ramp;
  logic after_end;

  assign outside = mbt_ecg_weigh && mbt_ecg_gated_s1 && !mbt_ecg_inside_s6;
  assign clamped = mbt_ecg_floor_s1 > MBT_Q15_ONE;
  assign on_ramp   = outside && !clamped && mbt_ecg_near_s7 && !mbt_ecg_at_floor &&
      mbt_ecg_drop != '0;
  assign after_end = mbt_ecg_after_wide < mbt_ecg_before_wide;

  c_wrap_inside :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_ecg_weigh && mbt_ecg_gated_s1 && mbt_ecg_inside_s6 &&
      mbt_ecg_start_s1 > mbt_ecg_end_s1);
  c_ramp_rise :
  cover property (@(posedge clk) disable iff (!rst_n) on_ramp && !after_end);
  c_ramp_fall :
  cover property (@(posedge clk) disable iff (!rst_n) on_ramp && after_end);
  c_ramp_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      outside && mbt_ecg_floor_s1 < MBT_Q15_ONE && mbt_ecg_ramp_s1 == '0);
  c_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) outside && clamped);

endmodule

bind mbt_ecg_phase mbt_ecg_phase_cov u_mbt_ecg_phase_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .mbt_ecg_weigh      (mbt_ecg_valid_pipe[MBT_ECG_LAT-1]),
    .mbt_ecg_gated_s1   (mbt_ecg_gated_s1),
    .mbt_ecg_start_s1   (mbt_ecg_start_s1),
    .mbt_ecg_end_s1     (mbt_ecg_end_s1),
    .mbt_ecg_ramp_s1    (mbt_ecg_ramp_s1),
    .mbt_ecg_floor_s1   (mbt_ecg_floor_s1),
    .mbt_ecg_inside_s6  (mbt_ecg_inside_s6),
    .mbt_ecg_near_s7    (mbt_ecg_near_s7),
    .mbt_ecg_at_floor   (mbt_ecg_at_floor),
    .mbt_ecg_drop       (mbt_ecg_drop),
    .mbt_ecg_after_wide (mbt_ecg_after_wide),
    .mbt_ecg_before_wide(mbt_ecg_before_wide)
);
