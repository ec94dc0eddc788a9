// ============================================================================
// mbt_chk_hist.v : checker heat, budget and slew history
// ============================================================================

module mbt_chk_hist (
    clk,
    rst_n,
    mbt_reg_enable,
    mbt_reg_hist_clear,
    mbt_reg_heat_init,
    mbt_reg_cfg_load,
    mbt_reg_cfg_nviews,
    mbt_reg_cfg_view_period,
    mbt_reg_cfg_kv,
    mbt_reg_cfg_ma_min,
    mbt_reg_cfg_heat_kcool,
    mbt_reg_cfg_heat_kheat,
    mbt_reg_cfg_heat_shift,
    mbt_reg_cfg_heat_init,
    mbt_chk_act_fallback,
    mbt_chk_safe,
    mbt_mod_rec_valid,
    mbt_chk_fin_valid,
    mbt_chk_fin_ma,
    mbt_lim_rec_valid,
    mbt_chk_cmd,
    mbt_chk_power_s1,
    mbt_chk_cmd_heat_s3,
    mbt_chk_ref,
    mbt_chk_sum,
    mbt_chk_heat,
    mbt_chk_decayed,
    mbt_chk_snap,
    mbt_chk_fsnap
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter RING_DEPTH = MBT_LIM_RING_DEPTH;
  parameter RING_AW = MBT_LIM_RING_AW;

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_enable;
  input wire mbt_reg_hist_clear;
  input wire mbt_reg_heat_init;
  input wire mbt_reg_cfg_load;
  input wire [MBT_NVIEWS_W-1:0] mbt_reg_cfg_nviews;
  input wire [MBT_PERIOD_W-1:0] mbt_reg_cfg_view_period;
  input wire [MBT_KV_W-1:0] mbt_reg_cfg_kv;
  input wire [MBT_MA_W-1:0] mbt_reg_cfg_ma_min;
  input wire [MBT_LIM_KCOOL_W-1:0] mbt_reg_cfg_heat_kcool;
  input wire [MBT_LIM_KHEAT_W-1:0] mbt_reg_cfg_heat_kheat;
  input wire [MBT_LIM_SHIFT_W-1:0] mbt_reg_cfg_heat_shift;
  input wire [MBT_HEAT_W-1:0] mbt_reg_cfg_heat_init;
  input wire [MBT_MA_W-1:0] mbt_chk_act_fallback;
  input wire mbt_chk_safe;
  input wire mbt_mod_rec_valid;
  input wire mbt_chk_fin_valid;
  input wire [MBT_MA_W-1:0] mbt_chk_fin_ma;
  input wire mbt_lim_rec_valid;
  input wire [MBT_MA_W-1:0] mbt_chk_cmd;
  output wire [MBT_LIM_K_W-1:0] mbt_chk_power_s1;
  output wire [MBT_LIM_AHEAT_W-1:0] mbt_chk_cmd_heat_s3;
  output reg [MBT_MA_W-1:0] mbt_chk_ref;
  output reg [MBT_BUDGET_W-1:0] mbt_chk_sum;
  output reg [MBT_HEAT_W-1:0] mbt_chk_heat;
  output reg [MBT_HEAT_W-1:0] mbt_chk_decayed;
  output reg [MBT_HEAT_W-1:0] mbt_chk_snap;
  output reg [MBT_MA_W-1:0] mbt_chk_fsnap;

  localparam NV = MBT_NVIEWS_W;
  localparam PROD_W = NV + MBT_MA_W;
  localparam KHALF_W = MBT_LIM_K_W / 2;
  localparam PART_W = KHALF_W + MBT_LIM_KHEAT_W;
  localparam ADD_STAGES = 3;
  localparam STEP_W = 7;
  localparam STEP_FIRST = 3;
  localparam STEP_SECOND = 6;
  localparam QUIET_W = 4;

  // ==========================================================================
  // Slew reference
  // ==========================================================================
  wire [MBT_MA_W-1:0] mbt_chk_ref_source = mbt_chk_fin_valid ? mbt_chk_fin_ma : mbt_chk_ref;
  wire mbt_chk_ref_lower = mbt_chk_safe && (mbt_chk_act_fallback < mbt_chk_ref_source);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_ref <= {MBT_MA_W{1'b0}};
    end else if (mbt_reg_hist_clear) begin
      mbt_chk_ref <= mbt_reg_cfg_ma_min;
    end else if (mbt_chk_fin_valid || mbt_chk_safe) begin
      mbt_chk_ref <= mbt_chk_ref_lower ? mbt_chk_act_fallback : mbt_chk_ref_source;
    end
  end

  // ==========================================================================
  // Budget window, written downwards from slot N - 2
  // ==========================================================================
  wire [NV-1:0] mbt_chk_top_slot = mbt_reg_cfg_nviews - {{(NV - 2) {1'b0}}, 2'd2};
  wire [NV-1:0] mbt_chk_full_count = mbt_reg_cfg_nviews - {{(NV - 1) {1'b0}}, 1'b1};

  reg [NV-1:0] mbt_chk_slot;
  reg [NV-1:0] mbt_chk_written;
  reg [MBT_MA_W-1:0] mbt_chk_leaving;
  reg mbt_chk_fetch;
  reg mbt_chk_fetched;

  wire [MBT_MA_W-1:0] mbt_chk_ring_rdata;

  mbt_ram_sp #(
      .DEPTH (RING_DEPTH),
      .WIDTH (MBT_MA_W),
      .ADDR_W(RING_AW)
  ) u_ring (
      .clk  (clk),
      .en   (mbt_chk_fin_valid || mbt_chk_fetch),
      .we   (mbt_chk_fin_valid),
      .addr (mbt_chk_slot[RING_AW-1:0]),
      .wdata(mbt_chk_fin_ma),
      .rdata(mbt_chk_ring_rdata)
  );

  // N x min - min, the slots before the clear counted as min
  wire [PROD_W-1:0] mbt_chk_n_by_min = {{(MBT_MA_W - NV) {1'b0}}, mbt_reg_cfg_nviews} *
      mbt_reg_cfg_ma_min;
  wire [PROD_W-1:0] mbt_chk_clear_value = mbt_chk_n_by_min - {{NV{1'b0}}, mbt_reg_cfg_ma_min};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_slot    <= {NV{1'b0}};
      mbt_chk_written <= {NV{1'b0}};
      mbt_chk_leaving <= {MBT_MA_W{1'b0}};
      mbt_chk_fetch   <= 1'b0;
      mbt_chk_fetched <= 1'b0;
      mbt_chk_sum     <= {MBT_BUDGET_W{1'b0}};
    end else begin
      mbt_chk_fetch   <= mbt_reg_hist_clear || mbt_chk_fin_valid;
      mbt_chk_fetched <= mbt_chk_fetch;

      if (mbt_reg_hist_clear) begin
        mbt_chk_slot    <= mbt_chk_top_slot;
        mbt_chk_written <= {NV{1'b0}};
        mbt_chk_sum     <= {{(MBT_BUDGET_W - PROD_W) {1'b0}}, mbt_chk_clear_value};
      end else if (mbt_chk_fin_valid) begin
        mbt_chk_slot <= (mbt_chk_slot == {NV{1'b0}}) ? mbt_chk_top_slot : mbt_chk_slot - 1'b1;
        mbt_chk_written <= (mbt_chk_written < mbt_chk_full_count) ? mbt_chk_written + 1'b1 :
            mbt_chk_written;
        mbt_chk_sum <= mbt_chk_sum + {{(MBT_BUDGET_W - MBT_MA_W) {1'b0}}, mbt_chk_fin_ma} -
            {{(MBT_BUDGET_W - MBT_MA_W) {1'b0}}, mbt_chk_leaving};
      end

      if (mbt_chk_fetched) begin
        mbt_chk_leaving <= (mbt_chk_written < mbt_chk_full_count) ? mbt_reg_cfg_ma_min :
            mbt_chk_ring_rdata;
      end
    end
  end

  // ==========================================================================
  // Anode heat
  // ==========================================================================

  // Heat of a setpoint as ((kV x m) x k_heat) >> s, for the command in the
  // cycle it enters and for the final setpoint in every other cycle. The
  // next command comes ten cycles after a final setpoint at the earliest,
  // so the two never meet.
  wire [MBT_MA_W-1:0] mbt_chk_heat_source = mbt_lim_rec_valid ? mbt_chk_cmd : mbt_chk_fin_ma;
  reg [MBT_LIM_K_W-1:0] mbt_chk_kv_ma_s1;
  reg [PART_W-1:0] mbt_chk_part_hi_s2;
  reg [PART_W-1:0] mbt_chk_part_lo_s2;
  reg [MBT_LIM_AHEAT_W-1:0] mbt_chk_added_s3;
  reg [ADD_STAGES-1:0] mbt_chk_add_stage;

  wire [MBT_LIM_AHEAT_W-1:0] mbt_chk_added_full = {mbt_chk_part_hi_s2, {KHALF_W{1'b0}}} +
      {{KHALF_W{1'b0}}, mbt_chk_part_lo_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_kv_ma_s1   <= {MBT_LIM_K_W{1'b0}};
      mbt_chk_part_hi_s2 <= {PART_W{1'b0}};
      mbt_chk_part_lo_s2 <= {PART_W{1'b0}};
      mbt_chk_added_s3   <= {MBT_LIM_AHEAT_W{1'b0}};
      mbt_chk_add_stage  <= {ADD_STAGES{1'b0}};
    end else begin
      mbt_chk_add_stage <= {mbt_chk_add_stage[ADD_STAGES-2:0], mbt_chk_fin_valid};
      mbt_chk_kv_ma_s1 <= {{(MBT_MA_W - MBT_KV_W) {1'b0}}, mbt_reg_cfg_kv} * mbt_chk_heat_source;
      mbt_chk_part_hi_s2 <= {{(MBT_LIM_KHEAT_W - KHALF_W) {1'b0}},
          mbt_chk_kv_ma_s1[MBT_LIM_K_W-1:KHALF_W]} * mbt_reg_cfg_heat_kheat;
      mbt_chk_part_lo_s2 <= {{(MBT_LIM_KHEAT_W - KHALF_W) {1'b0}},
          mbt_chk_kv_ma_s1[KHALF_W-1:0]} * mbt_reg_cfg_heat_kheat;
      mbt_chk_added_s3 <= mbt_chk_added_full >> mbt_reg_cfg_heat_shift;
    end
  end

  assign mbt_chk_power_s1 = mbt_chk_kv_ma_s1;
  assign mbt_chk_cmd_heat_s3 = mbt_chk_added_s3;

  // Decay of H, then of decay(H), through one pipeline, formed again after
  // H or k_cool changes. decay(H) is fed back as it leaves, so it is held
  // from four cycles and decay(decay(H)) from seven cycles after the change.
  reg [STEP_W-1:0] mbt_chk_decay_step;
  reg [MBT_LIM_KCOOL_W-1:0] mbt_chk_kcool_seen;
  reg [MBT_HEAT_W-1:0] mbt_chk_heat_decayed2;
  wire [MBT_HEAT_W-1:0] mbt_chk_decay_result;
  wire [MBT_HEAT_W-1:0] mbt_chk_decay_source = (|mbt_chk_decay_step[STEP_SECOND-1:STEP_FIRST]) ?
      mbt_chk_decay_result : mbt_chk_heat;
  wire mbt_chk_decay_restart;
  wire mbt_chk_heat_update;

  mbt_chk_decay u_decay (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbt_chk_decay_heat_s0 (mbt_chk_decay_source),
      .mbt_chk_decay_kcool_s0(mbt_reg_cfg_heat_kcool),
      .mbt_chk_decay_heat_s3 (mbt_chk_decay_result)
  );

  assign mbt_chk_decay_restart = mbt_chk_heat_update ||
      (mbt_chk_kcool_seen != mbt_reg_cfg_heat_kcool);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_decay_step    <= {STEP_W{1'b0}};
      mbt_chk_kcool_seen    <= {MBT_LIM_KCOOL_W{1'b0}};
      mbt_chk_decayed  <= {MBT_HEAT_W{1'b0}};
      mbt_chk_heat_decayed2 <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_chk_kcool_seen <= mbt_reg_cfg_heat_kcool;
      mbt_chk_decay_step <= mbt_chk_decay_restart ? {{(STEP_W - 1) {1'b0}}, 1'b1} :
          {mbt_chk_decay_step[STEP_W-2:0], 1'b0};
      if (mbt_chk_decay_step[STEP_FIRST]) begin
        mbt_chk_decayed <= mbt_chk_decay_result;
      end
      if (mbt_chk_decay_step[STEP_SECOND]) begin
        mbt_chk_heat_decayed2 <= mbt_chk_decay_result;
      end
    end
  end

  // Cooling steps while disabled
  reg [MBT_PERIOD_W-1:0] mbt_chk_since_step;
  reg mbt_chk_step_due;
  reg mbt_chk_busy;
  reg [QUIET_W-1:0] mbt_chk_settle;

  // decay(H) is stale from the cycle k_cool changes until the restarted
  // pipeline has delivered it again
  wire mbt_chk_decay_fresh = !(|mbt_chk_decay_step[STEP_FIRST:0]) &&
      (mbt_chk_kcool_seen == mbt_reg_cfg_heat_kcool);

  // Due when the view period left is zero or negative, so that a period
  // lowered below the count takes effect at once
  wire [MBT_PERIOD_W:0] mbt_chk_period_left = {1'b0, mbt_reg_cfg_view_period} -
      {1'b0, mbt_chk_since_step};
  wire mbt_chk_period_end = mbt_chk_period_left[MBT_PERIOD_W] || !(|mbt_chk_period_left);
  wire mbt_chk_step_now = (mbt_chk_step_due || mbt_chk_period_end) && !mbt_reg_enable &&
      !mbt_chk_busy && !mbt_mod_rec_valid &&
      (mbt_chk_settle == {QUIET_W{1'b0}}) && mbt_chk_decay_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_since_step <= {MBT_PERIOD_W{1'b0}};
      mbt_chk_step_due   <= 1'b0;
      mbt_chk_busy       <= 1'b0;
      mbt_chk_settle     <= {QUIET_W{1'b0}};
    end else begin
      mbt_chk_since_step <= mbt_reg_enable ? {MBT_PERIOD_W{1'b0}} :
          (mbt_chk_period_end ? {{(MBT_PERIOD_W - 1) {1'b0}}, 1'b1} : mbt_chk_since_step + 1'b1);
      mbt_chk_step_due   <= !mbt_reg_enable && (mbt_chk_step_due || mbt_chk_period_end) &&
          !mbt_chk_step_now;
      mbt_chk_busy <= mbt_mod_rec_valid || (mbt_chk_busy && !mbt_chk_fin_valid);
      mbt_chk_settle     <= mbt_chk_fin_valid ? MBT_LIM_TICK_QUIET[QUIET_W-1:0] :
          ((mbt_chk_settle == {QUIET_W{1'b0}}) ? {QUIET_W{1'b0}} : mbt_chk_settle - 1'b1);
    end
  end

  // Heat state
  assign mbt_chk_heat_update = mbt_reg_heat_init || mbt_chk_add_stage[ADD_STAGES-1] ||
      mbt_chk_step_now;

  wire [MBT_LIM_AHEAT_W:0] mbt_chk_heat_next = {{(MBT_LIM_AHEAT_W - MBT_HEAT_W + 1) {1'b0}},
      mbt_chk_decayed} + {1'b0, mbt_chk_added_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_heat  <= {MBT_HEAT_W{1'b0}};
      mbt_chk_snap  <= {MBT_HEAT_W{1'b0}};
      mbt_chk_fsnap <= {MBT_MA_W{1'b0}};
    end else begin
      if (mbt_reg_heat_init) begin
        mbt_chk_heat <= mbt_reg_cfg_heat_init;
      end else if (mbt_chk_add_stage[ADD_STAGES-1]) begin
        mbt_chk_heat <= (mbt_chk_heat_next > {{(MBT_LIM_AHEAT_W - MBT_HEAT_W + 1) {1'b0}},
            {MBT_HEAT_W{1'b1}}}) ? {MBT_HEAT_W{1'b1}} :
            mbt_chk_heat_next[MBT_HEAT_W-1:0];
      end else if (mbt_chk_step_now) begin
        mbt_chk_heat <= mbt_chk_decayed;
      end

      if (mbt_reg_heat_init || mbt_reg_cfg_load) begin
        mbt_chk_snap  <= mbt_reg_heat_init ? mbt_reg_cfg_heat_init : mbt_chk_heat;
        mbt_chk_fsnap <= {MBT_MA_W{1'b0}};
      end else if (mbt_chk_fin_valid) begin
        mbt_chk_snap  <= mbt_chk_heat_decayed2;
        mbt_chk_fsnap <= mbt_chk_fin_ma;
      end
    end
  end

endmodule
