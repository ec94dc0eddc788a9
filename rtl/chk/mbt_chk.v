// ============================================================================
// mbt_chk.v : checker, diverse cap check and safe setpoint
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

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter RING_DEPTH = MBT_LIM_RING_DEPTH;
  parameter RING_AW = MBT_LIM_RING_AW;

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
  input wire [MBT_LIM_KCOOL_W-1:0] mbt_reg_cfg_heat_kcool;
  input wire [MBT_LIM_KHEAT_W-1:0] mbt_reg_cfg_heat_kheat;
  input wire [MBT_LIM_SHIFT_W-1:0] mbt_reg_cfg_heat_shift;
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
  output reg mbt_chk_rec_valid;
  output reg [MBT_REC_W-1:0] mbt_chk_rec;
  output reg mbt_chk_fin_valid;
  output reg [MBT_MA_W-1:0] mbt_chk_fin_ma;
  output wire mbt_chk_safe;
  output wire [MBT_MA_W-1:0] mbt_chk_fallback;
  output wire [MBT_CAUSE_W-1:0] mbt_chk_cause;
  output wire mbt_chk_view_timeout;
  output wire [MBT_HEAT_W-1:0] mbt_chk_heat;
  output reg mbt_chk_evt_valid;
  output reg [MBT_EVT_CODE_W-1:0] mbt_chk_evt_code;
  output reg [MBT_SEQ_W-1:0] mbt_chk_evt_seq;
  output reg [MBT_EVT_DATA_W-1:0] mbt_chk_evt_data;

  localparam [MBT_MA_W-1:0] MA_FULL = {MBT_MA_W{1'b1}};
  localparam LAT = MBT_CHK_LAT;
  localparam HEAT_PAD_W = MBT_LIM_AHEAT_W + 1 - MBT_HEAT_W;  // 9
  localparam FAIL_PAD_W = MBT_EVT_DATA_W - MBT_MA_W - MBT_CHK_FAIL_W;  // 9

  // ==========================================================================
  // Active copies
  // ==========================================================================
  wire mbt_chk_commit = mbt_lim_rec_valid && mbt_lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT];
  wire mbt_chk_load = mbt_reg_cfg_load || mbt_chk_commit;

  reg [MBT_MA_W-1:0] mbt_chk_act_up;
  reg [MBT_MA_W-1:0] mbt_chk_act_down;
  reg [MBT_POWER_W-1:0] mbt_chk_act_power;
  reg [MBT_HEAT_W-1:0] mbt_chk_act_limit;
  reg [MBT_BUDGET_W-1:0] mbt_chk_act_budget;
  reg [MBT_MA_W-1:0] mbt_chk_act_fallback;
  reg [MBT_HEAT_RECIP_W-1:0] mbt_chk_act_recip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_act_up       <= {MBT_MA_W{1'b0}};
      mbt_chk_act_down     <= {MBT_MA_W{1'b0}};
      mbt_chk_act_power    <= {MBT_POWER_W{1'b0}};
      mbt_chk_act_limit    <= {MBT_HEAT_W{1'b0}};
      mbt_chk_act_budget   <= {MBT_BUDGET_W{1'b0}};
      mbt_chk_act_fallback <= {MBT_MA_W{1'b0}};
      mbt_chk_act_recip    <= {MBT_HEAT_RECIP_W{1'b0}};
    end else if (mbt_chk_load) begin
      mbt_chk_act_up       <= mbt_reg_shd_slew_up;
      mbt_chk_act_down     <= mbt_reg_shd_slew_down;
      mbt_chk_act_power    <= mbt_reg_shd_power_cap;
      mbt_chk_act_limit    <= mbt_reg_shd_heat_limit;
      mbt_chk_act_budget   <= mbt_reg_shd_budget;
      mbt_chk_act_fallback <= mbt_reg_shd_fallback;
      mbt_chk_act_recip    <= mbt_reg_drv_heat_recip;
    end
  end

  assign mbt_chk_fallback = mbt_chk_act_fallback;

  // ==========================================================================
  // History
  // ==========================================================================
  wire [       MBT_MA_W-1:0] mbt_chk_cmd = mbt_lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W];
  wire [       MBT_MA_W-1:0] mbt_chk_ref;
  wire [   MBT_BUDGET_W-1:0] mbt_chk_sum;
  wire [     MBT_HEAT_W-1:0] mbt_chk_decayed;
  wire [     MBT_HEAT_W-1:0] mbt_chk_snap;
  wire [       MBT_MA_W-1:0] mbt_chk_fsnap;
  wire [    MBT_LIM_K_W-1:0] mbt_chk_power_s1;
  wire [MBT_LIM_AHEAT_W-1:0] mbt_chk_cmd_heat_s3;

  mbt_chk_hist #(
      .RING_DEPTH(RING_DEPTH),
      .RING_AW   (RING_AW)
  ) u_hist (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (mbt_reg_enable),
      .mbt_reg_hist_clear     (mbt_reg_hist_clear),
      .mbt_reg_heat_init      (mbt_reg_heat_init),
      .mbt_reg_cfg_load       (mbt_reg_cfg_load),
      .mbt_reg_cfg_nviews     (mbt_reg_cfg_nviews),
      .mbt_reg_cfg_view_period(mbt_reg_cfg_view_period),
      .mbt_reg_cfg_kv         (mbt_reg_cfg_kv),
      .mbt_reg_cfg_ma_min     (mbt_reg_cfg_ma_min),
      .mbt_reg_cfg_heat_kcool (mbt_reg_cfg_heat_kcool),
      .mbt_reg_cfg_heat_kheat (mbt_reg_cfg_heat_kheat),
      .mbt_reg_cfg_heat_shift (mbt_reg_cfg_heat_shift),
      .mbt_reg_cfg_heat_init  (mbt_reg_cfg_heat_init),
      .mbt_chk_act_fallback   (mbt_chk_act_fallback),
      .mbt_chk_safe           (mbt_chk_safe),
      .mbt_mod_rec_valid      (mbt_mod_rec_valid),
      .mbt_chk_fin_valid      (mbt_chk_fin_valid),
      .mbt_chk_fin_ma         (mbt_chk_fin_ma),
      .mbt_lim_rec_valid      (mbt_lim_rec_valid),
      .mbt_chk_cmd            (mbt_chk_cmd),
      .mbt_chk_power_s1       (mbt_chk_power_s1),
      .mbt_chk_cmd_heat_s3    (mbt_chk_cmd_heat_s3),
      .mbt_chk_ref            (mbt_chk_ref),
      .mbt_chk_sum            (mbt_chk_sum),
      .mbt_chk_heat           (mbt_chk_heat),
      .mbt_chk_decayed        (mbt_chk_decayed),
      .mbt_chk_snap           (mbt_chk_snap),
      .mbt_chk_fsnap          (mbt_chk_fsnap)
  );

  // Slew reference as the limiter read it in its loop stage, lowered to the
  // fallback in a safe cycle, and whether safe state was high since then
  wire [MBT_MA_W-1:0] mbt_chk_ref_read = (mbt_chk_safe && (mbt_chk_act_fallback < mbt_chk_ref)) ?
      mbt_chk_act_fallback : mbt_chk_ref;

  reg [MBT_MA_W-1:0] mbt_chk_ref_d1;
  reg [MBT_MA_W-1:0] mbt_chk_ref_d2;
  reg [MBT_MA_W-1:0] mbt_chk_ref_d3;
  reg mbt_chk_seen_d1;
  reg mbt_chk_seen_d2;
  reg mbt_chk_seen_d3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_ref_d1  <= {MBT_MA_W{1'b0}};
      mbt_chk_ref_d2  <= {MBT_MA_W{1'b0}};
      mbt_chk_ref_d3  <= {MBT_MA_W{1'b0}};
      mbt_chk_seen_d1 <= 1'b1;
      mbt_chk_seen_d2 <= 1'b1;
      mbt_chk_seen_d3 <= 1'b1;
    end else begin
      mbt_chk_ref_d1  <= mbt_chk_ref_read;
      mbt_chk_ref_d2  <= mbt_chk_ref_d1;
      mbt_chk_ref_d3  <= mbt_chk_ref_d2;
      mbt_chk_seen_d1 <= mbt_chk_safe;
      mbt_chk_seen_d2 <= mbt_chk_seen_d1 || mbt_chk_safe;
      mbt_chk_seen_d3 <= mbt_chk_seen_d2 || mbt_chk_safe;
    end
  end

  // Safe state seen by the record in the checker, up to the cycle before
  // its verdict. A clear does not reset it.
  reg mbt_chk_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_seen <= 1'b1;
    end else if (mbt_lim_rec_valid) begin
      mbt_chk_seen <= mbt_chk_seen_d3 || mbt_chk_safe;
    end else begin
      mbt_chk_seen <= mbt_chk_seen || mbt_chk_safe;
    end
  end

  // ==========================================================================
  // c0: products and differences of the command
  // ==========================================================================
  wire [  MBT_HEAT_W-1:0] mbt_chk_limit_use =
      mbt_chk_commit ? mbt_reg_shd_heat_limit : mbt_chk_act_limit;
  wire [  MBT_HEAT_W-1:0] mbt_chk_headroom =
      (mbt_chk_limit_use > mbt_chk_snap) ? mbt_chk_limit_use - mbt_chk_snap : {MBT_HEAT_W{1'b0}};

  reg [LAT-2:0] mbt_chk_valid_s;
  reg [MBT_REC_W-1:0] mbt_chk_rec_s1;
  reg [MBT_MA_W-1:0] mbt_chk_cmd_s1;
  reg [MBT_MA_W:0] mbt_chk_rise_s1;
  reg [MBT_MA_W:0] mbt_chk_fall_s1;
  reg [MBT_HEAT_W-1:0] mbt_chk_headroom_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_valid_s     <= {(LAT - 1) {1'b0}};
      mbt_chk_cmd_s1      <= {MBT_MA_W{1'b0}};
      mbt_chk_rise_s1     <= {(MBT_MA_W + 1) {1'b0}};
      mbt_chk_fall_s1     <= {(MBT_MA_W + 1) {1'b0}};
      mbt_chk_headroom_s1 <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_chk_valid_s <= {mbt_chk_valid_s[LAT-3:0], mbt_lim_rec_valid};
      if (mbt_lim_rec_valid) begin
        mbt_chk_cmd_s1      <= mbt_chk_cmd;
        mbt_chk_rise_s1     <= {1'b0, mbt_chk_cmd} - {1'b0, mbt_chk_ref_d3};
        mbt_chk_fall_s1     <= {1'b0, mbt_chk_ref_d3} - {1'b0, mbt_chk_cmd};
        mbt_chk_headroom_s1 <= mbt_chk_headroom;
      end
    end
  end

  // One record at most is in flight, so the record waits in one register
  always @(posedge clk) begin
    if (mbt_lim_rec_valid) begin
      mbt_chk_rec_s1 <= mbt_lim_rec;
    end
  end

  wire mbt_chk_cut_s1 = mbt_chk_rec_s1[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT];

  // ==========================================================================
  // c1: the single-term tests
  // ==========================================================================
  reg [MBT_BUDGET_W:0] mbt_chk_window_s2;
  reg [MBT_CHK_FAIL_W-1:0] mbt_chk_fail_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_window_s2 <= {(MBT_BUDGET_W + 1) {1'b0}};
      mbt_chk_fail_s2   <= {MBT_CHK_FAIL_W{1'b0}};
    end else if (mbt_chk_valid_s[0]) begin
      mbt_chk_window_s2 <= {1'b0, mbt_chk_sum} +
          {{(MBT_BUDGET_W - MBT_MA_W + 1) {1'b0}}, mbt_chk_cmd_s1};
      mbt_chk_fail_s2 <= {MBT_CHK_FAIL_W{1'b0}};
      mbt_chk_fail_s2[MBT_CHK_FAIL_MIN] <= mbt_chk_cmd_s1 < mbt_reg_cfg_ma_min;
      mbt_chk_fail_s2[MBT_CHK_FAIL_MAX] <= mbt_chk_cmd_s1 > mbt_reg_cfg_ma_max;
      mbt_chk_fail_s2[MBT_CHK_FAIL_POWER] <=
          {{(MBT_POWER_W - MBT_LIM_K_W) {1'b0}}, mbt_chk_power_s1} > mbt_chk_act_power;
      mbt_chk_fail_s2[MBT_CHK_FAIL_SLEW_UP] <=
          !mbt_chk_rise_s1[MBT_MA_W] && (mbt_chk_rise_s1[MBT_MA_W-1:0] > mbt_chk_act_up);
      mbt_chk_fail_s2[MBT_CHK_FAIL_SLEW_DOWN] <= !mbt_chk_cut_s1 &&
          !mbt_chk_fall_s1[MBT_MA_W] && (mbt_chk_fall_s1[MBT_MA_W-1:0] > mbt_chk_act_down);
    end
  end

  // Heat bound for the safe setpoint, c1 to c5
  wire [MBT_CHK_BOUND_W-1:0] mbt_chk_bound_s5;

  mbt_chk_bound u_bound (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbt_chk_headroom_s1   (mbt_chk_headroom_s1),
      .mbt_chk_act_recip     (mbt_chk_act_recip),
      .mbt_reg_cfg_heat_shift(mbt_reg_cfg_heat_shift),
      .mbt_chk_bound_s5      (mbt_chk_bound_s5)
  );

  // ==========================================================================
  // c2: budget test
  // ==========================================================================
  reg [MBT_CHK_FAIL_W-1:0] mbt_chk_fail_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_fail_s3 <= {MBT_CHK_FAIL_W{1'b0}};
    end else if (mbt_chk_valid_s[1]) begin
      mbt_chk_fail_s3 <= mbt_chk_fail_s2;
      mbt_chk_fail_s3[MBT_CHK_FAIL_BUDGET] <= mbt_chk_window_s2 > {1'b0, mbt_chk_act_budget};
    end
  end

  // ==========================================================================
  // c3: heat after the command, safe setpoint without the heat bound
  // ==========================================================================
  // The slew term takes the reference as it stands now, lowered by every safe
  // cycle since the loop stage. A later lowering with the same fallback
  // cannot change min(fallback, ref + up), so c3 is late enough.
  wire [MBT_MA_W:0] mbt_chk_safe_rise = {1'b0, mbt_chk_ref} + {1'b0, mbt_chk_act_up};
  wire [MBT_MA_W-1:0] mbt_chk_safe_slew = mbt_chk_safe_rise[MBT_MA_W] ? MA_FULL :
      mbt_chk_safe_rise[MBT_MA_W-1:0];
  wire [MBT_BUDGET_W-1:0] mbt_chk_budget_room =
      (mbt_chk_act_budget > mbt_chk_sum) ? mbt_chk_act_budget - mbt_chk_sum : {MBT_BUDGET_W{1'b0}};
  wire [MBT_MA_W-1:0] mbt_chk_budget_cap = (|mbt_chk_budget_room[MBT_BUDGET_W-1:MBT_MA_W]) ?
      MA_FULL : mbt_chk_budget_room[MBT_MA_W-1:0];
  wire [MBT_MA_W-1:0] mbt_chk_slew_budget =
      (mbt_chk_safe_slew < mbt_chk_budget_cap) ? mbt_chk_safe_slew : mbt_chk_budget_cap;

  reg [MBT_LIM_AHEAT_W:0] mbt_chk_heat_after_s4;
  reg [MBT_CHK_FAIL_W-1:0] mbt_chk_fail_s4;
  reg [MBT_MA_W-1:0] mbt_chk_partial_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_heat_after_s4 <= {(MBT_LIM_AHEAT_W + 1) {1'b0}};
      mbt_chk_fail_s4       <= {MBT_CHK_FAIL_W{1'b0}};
      mbt_chk_partial_s4    <= {MBT_MA_W{1'b0}};
    end else if (mbt_chk_valid_s[2]) begin
      mbt_chk_heat_after_s4 <= {{HEAT_PAD_W{1'b0}}, mbt_chk_decayed} + {1'b0, mbt_chk_cmd_heat_s3};
      mbt_chk_fail_s4 <= mbt_chk_fail_s3;
      mbt_chk_partial_s4 <= (mbt_chk_act_fallback < mbt_chk_slew_budget) ? mbt_chk_act_fallback :
          mbt_chk_slew_budget;
    end
  end

  // ==========================================================================
  // c4: heat test
  // ==========================================================================
  reg [MBT_CHK_FAIL_W-1:0] mbt_chk_fail_s5;
  reg [      MBT_MA_W-1:0] mbt_chk_partial_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_fail_s5    <= {MBT_CHK_FAIL_W{1'b0}};
      mbt_chk_partial_s5 <= {MBT_MA_W{1'b0}};
    end else if (mbt_chk_valid_s[3]) begin
      mbt_chk_fail_s5 <= mbt_chk_fail_s4;
      mbt_chk_fail_s5[MBT_CHK_FAIL_HEAT] <= mbt_chk_heat_after_s4 >
          {{HEAT_PAD_W{1'b0}}, mbt_chk_act_limit};
      mbt_chk_partial_s5 <= mbt_chk_partial_s4;
    end
  end

  // ==========================================================================
  // c5: safe setpoint, verdict and safe state
  // ==========================================================================
  wire [MBT_CHK_BOUND_W-1:0] mbt_chk_heat_rest =
      (mbt_chk_bound_s5 > {1'b0, mbt_chk_fsnap}) ? mbt_chk_bound_s5 - {1'b0, mbt_chk_fsnap} :
      {MBT_CHK_BOUND_W{1'b0}};
  wire [MBT_MA_W-1:0] mbt_chk_heat_cap = mbt_chk_heat_rest[MBT_CHK_BOUND_W-1] ? MA_FULL :
      mbt_chk_heat_rest[MBT_MA_W-1:0];
  wire [MBT_MA_W-1:0] mbt_chk_safe_top =
      (mbt_chk_partial_s5 < mbt_chk_heat_cap) ? mbt_chk_partial_s5 : mbt_chk_heat_cap;
  wire [MBT_MA_W-1:0] mbt_chk_safe_ma =
      (mbt_chk_safe_top < mbt_reg_cfg_ma_min) ? mbt_reg_cfg_ma_min : mbt_chk_safe_top;

  wire mbt_chk_verdict_valid = mbt_chk_valid_s[4];
  wire mbt_chk_failed = mbt_chk_verdict_valid && (mbt_chk_fail_s5 != 0);

  wire mbt_chk_safe_next;
  wire mbt_chk_entry_valid;
  wire [MBT_CAUSE_W-1:0] mbt_chk_entry_bits;
  wire mbt_chk_clear_valid;
  wire [MBT_CAUSE_W-1:0] mbt_chk_clear_bits;

  mbt_chk_safe u_safe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (mbt_reg_enable),
      .mbt_reg_cfg_load       (mbt_reg_cfg_load),
      .mbt_reg_safe_clear     (mbt_reg_safe_clear),
      .mbt_reg_cfg_view_period(mbt_reg_cfg_view_period),
      .mbt_ing_rec_valid      (mbt_ing_rec_valid),
      .mbt_ing_rec            (mbt_ing_rec),
      .mbt_ing_skip_end       (mbt_ing_skip_end),
      .mbt_ing_busy           (mbt_ing_busy),
      .mbt_glk_cause          (mbt_glk_cause),
      .mbt_chk_failed         (mbt_chk_failed),
      .mbt_chk_safe           (mbt_chk_safe),
      .mbt_chk_safe_next      (mbt_chk_safe_next),
      .mbt_chk_cause          (mbt_chk_cause),
      .mbt_chk_view_timeout   (mbt_chk_view_timeout),
      .mbt_chk_entry_valid    (mbt_chk_entry_valid),
      .mbt_chk_entry_bits     (mbt_chk_entry_bits),
      .mbt_chk_clear_valid    (mbt_chk_clear_valid),
      .mbt_chk_clear_bits     (mbt_chk_clear_bits)
  );

  // A record that saw safe state at any time from its loop stage leaves safe
  wire mbt_chk_rec_safe = mbt_chk_safe_next || mbt_chk_safe || mbt_chk_seen;
  wire [MBT_MA_W-1:0] mbt_chk_final = mbt_chk_rec_safe ? mbt_chk_safe_ma : mbt_chk_cmd_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_rec_valid <= 1'b0;
      mbt_chk_rec       <= {MBT_REC_W{1'b0}};
      mbt_chk_fin_valid <= 1'b0;
      mbt_chk_fin_ma    <= {MBT_MA_W{1'b0}};
    end else begin
      mbt_chk_rec_valid <= mbt_chk_verdict_valid;
      mbt_chk_fin_valid <= mbt_chk_verdict_valid;
      if (mbt_chk_verdict_valid) begin
        mbt_chk_fin_ma <= mbt_chk_final;
        mbt_chk_rec <= mbt_chk_rec_s1;
        mbt_chk_rec[MBT_REC_MAFIN_LSB+:MBT_MA_W] <= mbt_chk_final;
        mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE] <= mbt_chk_rec_safe ||
            mbt_chk_rec_s1[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE];
        mbt_chk_rec[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE_REDUCED] <=
            (mbt_chk_rec_safe && (mbt_chk_safe_ma < mbt_chk_act_fallback)) ||
            mbt_chk_rec_s1[MBT_REC_FLAGS_LSB+MBT_FLG_SAFE_REDUCED];
      end
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  localparam EVT_DEPTH = 3;
  localparam EVT_CNT_W = 2;
  localparam EVT_SUM_W = EVT_CNT_W + 1;

  reg [MBT_SEQ_W-1:0] mbt_chk_last_seq;
  reg [EVT_CNT_W-1:0] mbt_chk_evt_count;
  reg [EVT_DEPTH*MBT_EVT_CODE_W-1:0] mbt_chk_evt_codes;
  reg [EVT_DEPTH*MBT_SEQ_W-1:0] mbt_chk_evt_seqs;
  reg [EVT_DEPTH*MBT_EVT_DATA_W-1:0] mbt_chk_evt_datas;

  wire [MBT_SEQ_W-1:0] mbt_chk_seq_s1 = mbt_chk_rec_s1[MBT_REC_SEQ_LSB+:MBT_SEQ_W];
  wire [MBT_EVT_DATA_W-1:0] mbt_chk_clear_event = {
    {(MBT_EVT_DATA_W - MBT_CAUSE_W) {1'b0}}, mbt_chk_clear_bits
  };
  wire [MBT_EVT_DATA_W-1:0] mbt_chk_entry_event = {
    {(MBT_EVT_DATA_W - MBT_CAUSE_W) {1'b0}}, mbt_chk_entry_bits
  };
  wire [MBT_EVT_DATA_W-1:0] mbt_chk_fail_event = {
    {FAIL_PAD_W{1'b0}}, mbt_chk_fail_s5, mbt_chk_cmd_s1
  };

  // Head leaves, the rest move up one place
  wire mbt_chk_evt_pop = (mbt_chk_evt_count != {EVT_CNT_W{1'b0}});
  wire [EVT_CNT_W-1:0] mbt_chk_evt_kept = mbt_chk_evt_count -
      {{(EVT_CNT_W - 1) {1'b0}}, mbt_chk_evt_pop};
  wire [EVT_CNT_W-1:0] mbt_chk_evt_last = mbt_chk_evt_count - 1'b1;
  wire [MBT_EVT_CODE_W-1:0] mbt_chk_evt_tail = (mbt_chk_evt_kept != {EVT_CNT_W{1'b0}}) ?
      mbt_chk_evt_codes[mbt_chk_evt_last*MBT_EVT_CODE_W+:MBT_EVT_CODE_W] : MBT_EVT_NONE;

  // Raised events in take-effect order: clear, check failure, safe entry.
  // Only the newest waiting event that stays can take a merge, and a clear
  // or failure of the same cycle comes between it and a new entry.
  wire mbt_chk_clear_merge = mbt_chk_clear_valid && (mbt_chk_evt_tail == MBT_EVT_SAFE_CLEAR);
  wire mbt_chk_clear_push = mbt_chk_clear_valid && !mbt_chk_clear_merge;
  wire mbt_chk_fail_push = mbt_chk_failed;
  wire mbt_chk_entry_merge = mbt_chk_entry_valid && !mbt_chk_clear_valid && !mbt_chk_failed &&
      (mbt_chk_evt_tail == MBT_EVT_SAFE_ENTRY);
  wire mbt_chk_entry_push = mbt_chk_entry_valid && !mbt_chk_entry_merge;

  wire [EVT_SUM_W-1:0] mbt_chk_fail_slot = {1'b0, mbt_chk_evt_kept} +
      {{(EVT_SUM_W - 1) {1'b0}}, mbt_chk_clear_push};
  wire [EVT_SUM_W-1:0] mbt_chk_entry_slot = mbt_chk_fail_slot +
      {{(EVT_SUM_W - 1) {1'b0}}, mbt_chk_fail_push};
  wire [EVT_SUM_W-1:0] mbt_chk_evt_need = mbt_chk_entry_slot +
      {{(EVT_SUM_W - 1) {1'b0}}, mbt_chk_entry_push};

  wire [EVT_SUM_W-1:0] mbt_chk_merge_slot = {1'b0, mbt_chk_evt_kept} - 1'b1;

  wire [EVT_DEPTH*MBT_EVT_CODE_W-1:0] mbt_chk_evt_codes_next;
  wire [EVT_DEPTH*MBT_SEQ_W-1:0] mbt_chk_evt_seqs_next;
  wire [EVT_DEPTH*MBT_EVT_DATA_W-1:0] mbt_chk_evt_datas_next;

  genvar g;
  generate
    for (g = 0; g < EVT_DEPTH; g = g + 1) begin : g_slot
      localparam [EVT_SUM_W-1:0] SLOT = g;

      wire [MBT_EVT_CODE_W-1:0] mbt_chk_behind_code;
      wire [MBT_SEQ_W-1:0] mbt_chk_behind_seq;
      wire [MBT_EVT_DATA_W-1:0] mbt_chk_behind_data;
      reg [MBT_EVT_CODE_W-1:0] mbt_chk_slot_code;
      reg [MBT_SEQ_W-1:0] mbt_chk_slot_seq;
      reg [MBT_EVT_DATA_W-1:0] mbt_chk_slot_data;

      if (g + 1 < EVT_DEPTH) begin : g_behind
        assign mbt_chk_behind_code = mbt_chk_evt_codes[(g+1)*MBT_EVT_CODE_W+:MBT_EVT_CODE_W];
        assign mbt_chk_behind_seq  = mbt_chk_evt_seqs[(g+1)*MBT_SEQ_W+:MBT_SEQ_W];
        assign mbt_chk_behind_data = mbt_chk_evt_datas[(g+1)*MBT_EVT_DATA_W+:MBT_EVT_DATA_W];
      end else begin : g_last
        assign mbt_chk_behind_code = MBT_EVT_NONE;
        assign mbt_chk_behind_seq  = {MBT_SEQ_W{1'b0}};
        assign mbt_chk_behind_data = {MBT_EVT_DATA_W{1'b0}};
      end

      always @(*) begin
        mbt_chk_slot_code = MBT_EVT_NONE;
        mbt_chk_slot_seq  = {MBT_SEQ_W{1'b0}};
        mbt_chk_slot_data = {MBT_EVT_DATA_W{1'b0}};
        if (SLOT < {1'b0, mbt_chk_evt_kept}) begin
          mbt_chk_slot_code = mbt_chk_behind_code;
          mbt_chk_slot_seq  = mbt_chk_behind_seq;
          mbt_chk_slot_data = mbt_chk_behind_data;
          if (SLOT == mbt_chk_merge_slot && mbt_chk_clear_merge) begin
            mbt_chk_slot_data = mbt_chk_behind_data | mbt_chk_clear_event;
          end
          if (SLOT == mbt_chk_merge_slot && mbt_chk_entry_merge) begin
            mbt_chk_slot_data = mbt_chk_behind_data | mbt_chk_entry_event;
          end
        end else if (SLOT == {1'b0, mbt_chk_evt_kept} && mbt_chk_clear_push) begin
          mbt_chk_slot_code = MBT_EVT_SAFE_CLEAR;
          mbt_chk_slot_data = mbt_chk_clear_event;
        end else if (SLOT == mbt_chk_fail_slot && mbt_chk_fail_push) begin
          mbt_chk_slot_code = MBT_EVT_CHK_FAIL;
          mbt_chk_slot_seq  = mbt_chk_seq_s1;
          mbt_chk_slot_data = mbt_chk_fail_event;
        end else if (SLOT == mbt_chk_entry_slot && mbt_chk_entry_push) begin
          mbt_chk_slot_code = MBT_EVT_SAFE_ENTRY;
          mbt_chk_slot_data = mbt_chk_entry_event;
        end
      end

      assign mbt_chk_evt_codes_next[g*MBT_EVT_CODE_W+:MBT_EVT_CODE_W] = mbt_chk_slot_code;
      assign mbt_chk_evt_seqs_next[g*MBT_SEQ_W+:MBT_SEQ_W] = mbt_chk_slot_seq;
      assign mbt_chk_evt_datas_next[g*MBT_EVT_DATA_W+:MBT_EVT_DATA_W] = mbt_chk_slot_data;
    end
  endgenerate


  // Three entries hold the longest backlog because clears come from APB
  // writes at least three cycles apart and records 16 apart. An event past
  // the third would be lost, which the event proof of the harness rules out.
  wire [EVT_CNT_W-1:0] mbt_chk_evt_count_next = (mbt_chk_evt_need > EVT_DEPTH) ?
      EVT_DEPTH[EVT_CNT_W-1:0] : mbt_chk_evt_need[EVT_CNT_W-1:0];

  wire [MBT_EVT_CODE_W-1:0] mbt_chk_evt_head_code = mbt_chk_evt_codes[MBT_EVT_CODE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_last_seq  <= {MBT_SEQ_W{1'b0}};
      mbt_chk_evt_count <= {EVT_CNT_W{1'b0}};
      mbt_chk_evt_codes <= {(EVT_DEPTH * MBT_EVT_CODE_W) {1'b0}};
      mbt_chk_evt_seqs  <= {(EVT_DEPTH * MBT_SEQ_W) {1'b0}};
      mbt_chk_evt_datas <= {(EVT_DEPTH * MBT_EVT_DATA_W) {1'b0}};
      mbt_chk_evt_valid <= 1'b0;
      mbt_chk_evt_code  <= MBT_EVT_NONE;
      mbt_chk_evt_seq   <= {MBT_SEQ_W{1'b0}};
      mbt_chk_evt_data  <= {MBT_EVT_DATA_W{1'b0}};
    end else begin
      if (mbt_chk_verdict_valid) begin
        mbt_chk_last_seq <= mbt_chk_seq_s1;
      end

      mbt_chk_evt_count <= mbt_chk_evt_count_next;
      mbt_chk_evt_codes <= mbt_chk_evt_codes_next;
      mbt_chk_evt_seqs  <= mbt_chk_evt_seqs_next;
      mbt_chk_evt_datas <= mbt_chk_evt_datas_next;

      // A clear or entry carries the last record out when it leaves
      mbt_chk_evt_valid <= mbt_chk_evt_pop;
      if (mbt_chk_evt_pop) begin
        mbt_chk_evt_code <= mbt_chk_evt_head_code;
        mbt_chk_evt_seq  <= (mbt_chk_evt_head_code == MBT_EVT_CHK_FAIL) ?
            mbt_chk_evt_seqs[MBT_SEQ_W-1:0] : mbt_chk_last_seq;
        mbt_chk_evt_data <= mbt_chk_evt_datas[MBT_EVT_DATA_W-1:0];
      end
    end
  end

endmodule
