// ============================================================================
// mbt_lim_sva.sv : limiter assertions
// ============================================================================

module mbt_lim_sva (
    clk,
    rst_n,
    mbt_mod_rec_valid,
    mbt_lim_rec_valid,
    mbt_lim_rec,
    mbt_lim_evt_valid,
    mbt_chk_fin_valid,
    mbt_chk_fin_ma,
    mbt_reg_hist_clear,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_ma_min,
    mbt_reg_cfg_ma_max,
    mbt_reg_cfg_kv,
    mbt_reg_cfg_heat_kheat,
    mbt_reg_cfg_heat_shift,
    mbt_reg_cfg_heat_kcool,
    mbt_lim_act_up,
    mbt_lim_act_down,
    mbt_lim_act_pcap,
    mbt_lim_act_limit,
    mbt_lim_act_budget,
    mbt_lim_ref,
    mbt_lim_ref_read,
    mbt_lim_act_fallback,
    mbt_chk_safe,
    mbt_lim_sum,
    mbt_lim_heat,
    mbt_lim_outstanding,
    mbt_lim_heat_cap_s6,
    mbt_lim_budget_cap_s6,
    tick,
    in_flight,
    heat_decayed,
    heat_decayed2,
    decay_count,
    decay_kcool
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_mod_rec_valid;
  input wire mbt_lim_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_lim_rec;
  input wire mbt_lim_evt_valid;
  input wire mbt_chk_fin_valid;
  input wire [MBT_MA_W-1:0] mbt_chk_fin_ma;
  input wire mbt_reg_hist_clear;
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_max;
  input wire [MBT_KV_W-1:0] mbt_reg_cfg_kv;
  input wire [15:0] mbt_reg_cfg_heat_kheat;
  input wire [5:0] mbt_reg_cfg_heat_shift;
  input wire [31:0] mbt_reg_cfg_heat_kcool;
  input wire [MBT_MA_W-1:0] mbt_lim_act_up;
  input wire [MBT_MA_W-1:0] mbt_lim_act_down;
  input wire [MBT_MA_W-1:0] mbt_lim_act_pcap;
  input wire [MBT_HEAT_W-1:0] mbt_lim_act_limit;
  input wire [MBT_BUDGET_W-1:0] mbt_lim_act_budget;
  input wire [MBT_MA_W-1:0] mbt_lim_ref;
  input wire [MBT_MA_W-1:0] mbt_lim_ref_read;
  input wire [MBT_MA_W-1:0] mbt_lim_act_fallback;
  input wire mbt_chk_safe;
  input wire [MBT_BUDGET_W-1:0] mbt_lim_sum;
  input wire [MBT_HEAT_W-1:0] mbt_lim_heat;
  input wire [MBT_LIM_OUTST_W-1:0] mbt_lim_outstanding;
  input wire [MBT_MA_W-1:0] mbt_lim_heat_cap_s6;
  input wire [MBT_MA_W-1:0] mbt_lim_budget_cap_s6;
  input wire tick;
  input wire in_flight;
  input wire [MBT_HEAT_W-1:0] heat_decayed;
  input wire [MBT_HEAT_W-1:0] heat_decayed2;
  input wire [2:0] decay_count;
  input wire [31:0] decay_kcool;

  wire [       MBT_MA_W-1:0] malim = mbt_lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W];
  wire                       floor = (malim == mbt_reg_cfg_ma_min);
  wire [MBT_FLG_BOUND_W-1:0] code =
      mbt_lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_BOUND_LSB+:MBT_FLG_BOUND_W];
  wire [       MBT_MA_W-1:0] ref_safe =
      (mbt_lim_ref < mbt_lim_act_fallback) ? mbt_lim_ref : mbt_lim_act_fallback;
  wire [       MBT_MA_W-1:0] ref_read = mbt_chk_safe ? ref_safe : mbt_lim_ref;
  wire [               16:0] slew_top = {1'b0, ref_read} + {1'b0, mbt_lim_act_up};
  wire [               16:0] slew_low = {1'b0, ref_read} - {1'b0, mbt_lim_act_down};

  // exact anode heat after the view
  wire [               63:0] heat_k = 64'(mbt_reg_cfg_kv) * 64'(mbt_reg_cfg_heat_kheat);
  wire [               63:0] heat_add = (heat_k * 64'(malim)) >> mbt_reg_cfg_heat_shift;
  wire [               63:0] heat_cool = (64'(mbt_lim_heat) * 64'(mbt_reg_cfg_heat_kcool)) >> 32;
  wire [               63:0] heat_after = 64'(mbt_lim_heat) - heat_cool + heat_add;

  // spacing of input records
  int unsigned        gap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap <= MBT_LIM_II;
    else if (mbt_mod_rec_valid) gap <= 1;
    else if (gap < MBT_LIM_II) gap <= gap + 1;
  end

  // ==========================================================================
  // Handshake and pipeline
  // ==========================================================================
  a_input_spacing :
  assume property (@(posedge clk) disable iff (!rst_n) mbt_mod_rec_valid |-> gap >= MBT_LIM_II);

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_lim_rec_valid |-> $past(
      mbt_mod_rec_valid, MBT_LIM_LAT
  ));

  a_event_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_lim_evt_valid |-> mbt_lim_rec_valid);

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_lim_outstanding <= 2'd1);

  a_no_cooling_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> !in_flight && !mbt_lim_rec_valid);

  // ==========================================================================
  // Cap invariants of the limited setpoint
  // ==========================================================================
  a_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid |-> malim >= mbt_reg_cfg_ma_min);

  a_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid |-> floor || malim <= mbt_reg_cfg_ma_max);

  a_power :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid |-> floor || malim <= mbt_lim_act_pcap);

  // the loop stage reads min(ref, fallback) in every cycle of safe state
  a_ref_lowered_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_lim_ref_read == ref_read);

  a_slew_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid |-> floor || {1'b0, malim} <= $past(
      slew_top, 3
  ));

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid |-> floor || (33'(mbt_lim_sum) + 33'(malim) <= 33'(mbt_lim_act_budget)));

  a_heat :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && !mbt_chk_fin_valid |-> floor || heat_after <= 64'(mbt_lim_act_limit));

  // Final setpoints of the last N - 1 views, kept apart from the unit's own
  // window. A slot not written since the last clear counts as min.
  int unsigned window_q[$];
  longint unsigned window_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q.delete();
      window_total <= 0;
    end else if (mbt_reg_hist_clear) begin
      window_q.delete();
      for (int i = 1; i < int'(mbt_reg_cfg_nviews); i++) window_q.push_back(32'(mbt_reg_cfg_ma_min));
      window_total <= longint'(mbt_reg_cfg_nviews - 1) * longint'(mbt_reg_cfg_ma_min);
    end else if (mbt_chk_fin_valid && window_q.size() != 0) begin
      window_total <= window_total + longint'(mbt_chk_fin_ma) - longint'(window_q[$]);
      void'(window_q.pop_back());
      window_q.push_front(32'(mbt_chk_fin_ma));
    end
  end

  a_window_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && window_q.size() != 0 |->
      floor || window_total + longint'(malim) <= longint'(mbt_lim_act_budget));

  a_cut_flag :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_lim_rec_valid && !$past(
      slew_low[16], 3
  ) && ({1'b0, malim} < $past(
      slew_low, 3
  )) |-> mbt_lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT] && mbt_lim_evt_valid);

  // ==========================================================================
  // Shared decay pipeline
  // ==========================================================================
  localparam [2:0] DECAY_IDLE = 3'd7;
  wire [63:0] decay_1 = 64'(mbt_lim_heat) - ((64'(mbt_lim_heat) * 64'(mbt_reg_cfg_heat_kcool)) >> 32);
  wire [63:0] decay_2 = 64'(heat_decayed) - ((64'(heat_decayed) * 64'(mbt_reg_cfg_heat_kcool)) >> 32);

  a_decay_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      decay_count == DECAY_IDLE && decay_kcool == mbt_reg_cfg_heat_kcool
      |-> 64'(heat_decayed) == decay_1 && 64'(heat_decayed2) == decay_2);

  a_decay_ready_for_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick |-> decay_count > 3'd3 && decay_kcool == mbt_reg_cfg_heat_kcool);

  // a cooling step takes the decay of the present heat with the present k_cool
  a_tick_present_decay :
  assert property (@(posedge clk) disable iff (!rst_n) tick |-> 64'(heat_decayed) == decay_1);

  a_decay_ready_for_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_chk_fin_valid |-> decay_count == DECAY_IDLE);

  // ==========================================================================
  // Bound code names a limit equal to the result
  // ==========================================================================
  a_bound_code_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid |-> code <= MBT_BOUND_FLOOR);

  a_bound_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && code == MBT_BOUND_FLOOR |-> malim == mbt_reg_cfg_ma_min);

  a_bound_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && code == MBT_BOUND_MAX |-> malim == mbt_reg_cfg_ma_max);

  a_bound_power :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && code == MBT_BOUND_POWER |-> malim == mbt_lim_act_pcap &&
      malim < mbt_reg_cfg_ma_max);

  a_bound_heat :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && code == MBT_BOUND_HEAT |-> malim == mbt_lim_heat_cap_s6);

  a_bound_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && code == MBT_BOUND_BUDGET |-> malim == mbt_lim_budget_cap_s6 &&
      malim < mbt_lim_heat_cap_s6);

  a_bound_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_lim_rec_valid && code == MBT_BOUND_NONE |-> malim <= mbt_reg_cfg_ma_max &&
      malim <= mbt_lim_act_pcap && malim <= mbt_lim_heat_cap_s6 && malim <= mbt_lim_budget_cap_s6);

endmodule

bind mbt_lim mbt_lim_sva u_mbt_lim_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mbt_mod_rec_valid     (mbt_mod_rec_valid),
    .mbt_lim_rec_valid     (mbt_lim_rec_valid),
    .mbt_lim_rec           (mbt_lim_rec),
    .mbt_lim_evt_valid     (mbt_lim_evt_valid),
    .mbt_chk_fin_valid     (mbt_chk_fin_valid),
    .mbt_chk_fin_ma        (mbt_chk_fin_ma),
    .mbt_reg_hist_clear    (mbt_reg_hist_clear),
    .mbt_reg_cfg_nviews    (mbt_reg_cfg_nviews),
    .mbt_reg_cfg_ma_min    (mbt_reg_cfg_ma_min),
    .mbt_reg_cfg_ma_max    (mbt_reg_cfg_ma_max),
    .mbt_reg_cfg_kv        (mbt_reg_cfg_kv),
    .mbt_reg_cfg_heat_kheat(mbt_reg_cfg_heat_kheat),
    .mbt_reg_cfg_heat_shift(mbt_reg_cfg_heat_shift),
    .mbt_reg_cfg_heat_kcool(mbt_reg_cfg_heat_kcool),
    .mbt_lim_act_up        (mbt_lim_act_up),
    .mbt_lim_act_down      (mbt_lim_act_down),
    .mbt_lim_act_pcap      (mbt_lim_act_pcap),
    .mbt_lim_act_limit     (mbt_lim_act_limit),
    .mbt_lim_act_budget    (mbt_lim_act_budget),
    .mbt_lim_ref           (mbt_lim_ref),
    .mbt_lim_ref_read      (mbt_lim_ref_read),
    .mbt_lim_act_fallback  (mbt_lim_act_fallback),
    .mbt_chk_safe          (mbt_chk_safe),
    .mbt_lim_sum           (mbt_lim_sum),
    .mbt_lim_heat          (mbt_lim_heat),
    .mbt_lim_outstanding   (mbt_lim_outstanding),
    .mbt_lim_heat_cap_s6   (mbt_lim_heat_cap_s6),
    .mbt_lim_budget_cap_s6 (mbt_lim_budget_cap_s6),
    .tick                  (u_hist.mbt_lim_tick),
    .in_flight             (u_hist.mbt_lim_in_flight),
    .heat_decayed          (u_hist.mbt_lim_heat_decayed),
    .heat_decayed2         (u_hist.mbt_lim_decayed2),
    .decay_count           (u_hist.mbt_lim_decay_count),
    .decay_kcool           (u_hist.mbt_lim_decay_kcool)
);

bind mbt_lim mbt_heat_sva u_mbt_heat_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_kv     (mbt_reg_cfg_kv),
    .cfg_kheat  (mbt_reg_cfg_heat_kheat),
    .cfg_shift  (mbt_reg_cfg_heat_shift),
    .cfg_kcool  (mbt_reg_cfg_heat_kcool),
    .enable     (mbt_reg_enable),
    .heat_init  (mbt_reg_heat_init),
    .heat       (mbt_lim_heat),
    .limit      (mbt_lim_act_limit),
    .fin_valid  (mbt_chk_fin_valid),
    .fin_ma     (mbt_chk_fin_ma),
    .heat_snap  (u_hist.mbt_lim_snap),
    .fin_snap   (u_hist.mbt_lim_fsnap),
    .add_busy   (u_hist.mbt_lim_add_s1 || u_hist.mbt_lim_add_s2 || u_hist.mbt_lim_add_s3),
    .decay_in   (u_hist.mbt_lim_decay_in),
    .decay_out  (u_hist.mbt_lim_decay_out),
    .cap_valid  (mbt_lim_rec_valid && !mbt_chk_fin_valid),
    .heat_cap   (mbt_lim_heat_cap_s6),
    .view_period(mbt_reg_cfg_view_period),
    .step       (u_hist.mbt_lim_tick),
    .step_hold  (u_hist.mbt_lim_hold_tick)
);

// ----------------------------------------------------------------------------
// Cap coverage
// ----------------------------------------------------------------------------
module mbt_lim_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        valid_s7,
    input logic        commit,
    input logic [15:0] request,
    input logic [15:0] slewed,
    input logic [15:0] upper,
    input logic [15:0] result,
    input logic [15:0] hi,
    input logic [15:0] lo,
    input logic [15:0] heat_cap,
    input logic [15:0] budget_cap,
    input logic [15:0] power_cap,
    input logic [15:0] ma_min,
    input logic [15:0] ma_max,
    input logic        cut
);

  wire capped = valid_s7 && slewed > upper && upper >= ma_min;

  c_max_binds :
  cover property (@(posedge clk) disable iff (!rst_n) capped && upper == ma_max);
  c_power_binds :
  cover property (@(posedge clk) disable iff (!rst_n)
      capped && upper == power_cap && power_cap < ma_max);
  c_heat_binds :
  cover property (@(posedge clk) disable iff (!rst_n) capped && upper == heat_cap);
  c_budget_binds :
  cover property (@(posedge clk) disable iff (!rst_n) capped && upper == budget_cap);
  c_commit_budget_binds :
  cover property (@(posedge clk) disable iff (!rst_n) capped && upper == budget_cap && commit);
  c_slew_up_binds :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s7 && request > hi && result == hi);
  c_slew_down_binds :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s7 && request < lo && result == lo);
  c_min_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_s7 && result == ma_min && request < ma_min);
  c_cap_cut :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s7 && cut);

endmodule

bind mbt_lim mbt_lim_cov u_mbt_lim_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_s7  (mbt_lim_valid_s[6]),
    .commit    (mbt_lim_rec_s1[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT]),
    .request   (mbt_lim_request),
    .slewed    (mbt_lim_slewed_s7),
    .upper     (mbt_lim_upper_s7),
    .result    (mbt_lim_result),
    .hi        (mbt_lim_hi_s6),
    .lo        (mbt_lim_lo_s7),
    .heat_cap  (mbt_lim_heat_cap_s6),
    .budget_cap(mbt_lim_budget_cap_s6),
    .power_cap (mbt_lim_act_pcap),
    .ma_min    (mbt_reg_cfg_ma_min),
    .ma_max    (mbt_reg_cfg_ma_max),
    .cut       (mbt_lim_cut)
);
