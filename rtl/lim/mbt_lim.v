// ============================================================================
// mbt_lim.v : limiter, slew and caps in fixed priority
// ============================================================================

module mbt_lim (
    clk,
    rst_n,
    mbt_reg_enable,
    mbt_reg_cfg_load,
    mbt_reg_hist_clear,
    mbt_reg_heat_init,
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
    mbt_reg_shd_heat_limit,
    mbt_reg_shd_budget,
    mbt_reg_shd_fallback,
    mbt_reg_drv_pcap_ma,
    mbt_reg_drv_heat_recip,
    mbt_chk_safe,
    mbt_chk_fin_valid,
    mbt_chk_fin_ma,
    mbt_mod_rec_valid,
    mbt_mod_rec,
    mbt_lim_rec_valid,
    mbt_lim_rec,
    mbt_lim_heat,
    mbt_lim_evt_valid,
    mbt_lim_evt_code,
    mbt_lim_evt_seq,
    mbt_lim_evt_data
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
  input wire mbt_reg_cfg_load;
  input wire mbt_reg_hist_clear;
  input wire mbt_reg_heat_init;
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
  input wire [MBT_HEAT_W-1:0] mbt_reg_shd_heat_limit;
  input wire [MBT_BUDGET_W-1:0] mbt_reg_shd_budget;
  input wire [MBT_MA_W-1:0] mbt_reg_shd_fallback;
  input wire [MBT_MA_W-1:0] mbt_reg_drv_pcap_ma;
  input wire [MBT_HEAT_RECIP_W-1:0] mbt_reg_drv_heat_recip;
  input wire mbt_chk_safe;
  input wire mbt_chk_fin_valid;
  input wire [MBT_MA_W-1:0] mbt_chk_fin_ma;
  input wire mbt_mod_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_mod_rec;
  output reg mbt_lim_rec_valid;
  output reg [MBT_REC_W-1:0] mbt_lim_rec;
  output wire [MBT_HEAT_W-1:0] mbt_lim_heat;
  output reg mbt_lim_evt_valid;
  output reg [MBT_EVT_CODE_W-1:0] mbt_lim_evt_code;
  output reg [MBT_SEQ_W-1:0] mbt_lim_evt_seq;
  output reg [MBT_EVT_DATA_W-1:0] mbt_lim_evt_data;

  localparam [MBT_MA_W-1:0] MA_FULL = {MBT_MA_W{1'b1}};

  // ==========================================================================
  // Active copies
  // ==========================================================================
  wire mbt_lim_commit = mbt_mod_rec_valid && mbt_mod_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT];
  wire mbt_lim_load = mbt_reg_cfg_load || mbt_lim_commit;

  reg [MBT_MA_W-1:0] mbt_lim_act_up;
  reg [MBT_MA_W-1:0] mbt_lim_act_down;
  reg [MBT_HEAT_W-1:0] mbt_lim_act_limit;
  reg [MBT_BUDGET_W-1:0] mbt_lim_act_budget;
  reg [MBT_MA_W-1:0] mbt_lim_act_fallback;
  reg [MBT_MA_W-1:0] mbt_lim_act_pcap;
  reg [MBT_HEAT_RECIP_W-1:0] mbt_lim_act_recip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_act_up     <= {MBT_MA_W{1'b0}};
      mbt_lim_act_down   <= {MBT_MA_W{1'b0}};
      mbt_lim_act_limit  <= {MBT_HEAT_W{1'b0}};
      mbt_lim_act_budget <= {MBT_BUDGET_W{1'b0}};
      mbt_lim_act_pcap   <= {MBT_MA_W{1'b0}};
      mbt_lim_act_recip  <= {MBT_HEAT_RECIP_W{1'b0}};
    end else if (mbt_lim_load) begin
      mbt_lim_act_up     <= mbt_reg_shd_slew_up;
      mbt_lim_act_down   <= mbt_reg_shd_slew_down;
      mbt_lim_act_limit  <= mbt_reg_shd_heat_limit;
      mbt_lim_act_budget <= mbt_reg_shd_budget;
      mbt_lim_act_pcap   <= mbt_reg_drv_pcap_ma;
      mbt_lim_act_recip  <= mbt_reg_drv_heat_recip;
    end
  end

  // The fallback is loaded as the commit record leaves, in the cycle in which
  // the checker and the link load theirs, so that the slew references of
  // limiter and checker stay equal.
  wire mbt_lim_fallback_load = mbt_reg_cfg_load ||
      (mbt_lim_rec_valid && mbt_lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_COMMIT]);
  wire [MBT_MA_W-1:0] mbt_lim_fallback_next =
      mbt_lim_fallback_load ? mbt_reg_shd_fallback : mbt_lim_act_fallback;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_act_fallback <= {MBT_MA_W{1'b0}};
    end else begin
      mbt_lim_act_fallback <= mbt_lim_fallback_next;
    end
  end

  // kV x k_heat from the static fields
  reg [MBT_LIM_K_W-1:0] mbt_lim_heat_k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_heat_k <= {MBT_LIM_K_W{1'b0}};
    end else begin
      mbt_lim_heat_k <= {{(MBT_LIM_KHEAT_W - MBT_KV_W) {1'b0}}, mbt_reg_cfg_kv} *
          mbt_reg_cfg_heat_kheat;
    end
  end

  // ==========================================================================
  // History
  // ==========================================================================
  wire [    MBT_MA_W-1:0] mbt_lim_ref;
  wire [    MBT_MA_W-1:0] mbt_lim_ref_low;
  wire [MBT_BUDGET_W-1:0] mbt_lim_sum;
  wire [  MBT_HEAT_W-1:0] mbt_lim_decayed2;
  wire [  MBT_HEAT_W-1:0] mbt_lim_snap;
  wire [    MBT_MA_W-1:0] mbt_lim_fsnap;

  mbt_lim_hist #(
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
      .mbt_reg_cfg_ma_min     (mbt_reg_cfg_ma_min),
      .mbt_reg_cfg_heat_kcool (mbt_reg_cfg_heat_kcool),
      .mbt_reg_cfg_heat_shift (mbt_reg_cfg_heat_shift),
      .mbt_reg_cfg_heat_init  (mbt_reg_cfg_heat_init),
      .mbt_lim_heat_k         (mbt_lim_heat_k),
      .mbt_lim_act_fallback   (mbt_lim_act_fallback),
      .mbt_lim_fallback_next  (mbt_lim_fallback_next),
      .mbt_chk_safe           (mbt_chk_safe),
      .mbt_mod_rec_valid      (mbt_mod_rec_valid),
      .mbt_chk_fin_valid      (mbt_chk_fin_valid),
      .mbt_chk_fin_ma         (mbt_chk_fin_ma),
      .mbt_lim_ref            (mbt_lim_ref),
      .mbt_lim_ref_low        (mbt_lim_ref_low),
      .mbt_lim_sum            (mbt_lim_sum),
      .mbt_lim_heat           (mbt_lim_heat),
      .mbt_lim_decayed2       (mbt_lim_decayed2),
      .mbt_lim_snap           (mbt_lim_snap),
      .mbt_lim_fsnap          (mbt_lim_fsnap)
  );

  // Records between the limiter input and their final setpoint
  reg [MBT_LIM_OUTST_W-1:0] mbt_lim_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_outstanding <= {MBT_LIM_OUTST_W{1'b0}};
    end else if (mbt_mod_rec_valid && !mbt_chk_fin_valid) begin
      mbt_lim_outstanding <= mbt_lim_outstanding + 1'b1;
    end else if (!mbt_mod_rec_valid && mbt_chk_fin_valid && (mbt_lim_outstanding != 0)) begin
      mbt_lim_outstanding <= mbt_lim_outstanding - 1'b1;
    end
  end

  // ==========================================================================
  // s0: headroom against the heat state after the previous view
  // ==========================================================================

  // Before the previous final setpoint returns, decay(decay(H)) is the value
  // that the snapshot is about to take.
  wire [MBT_HEAT_W-1:0] mbt_lim_snap_use =
      (mbt_lim_outstanding == 0) ? mbt_lim_snap : mbt_lim_decayed2;
  wire [MBT_HEAT_W-1:0] mbt_lim_limit_use =
      mbt_lim_commit ? mbt_reg_shd_heat_limit : mbt_lim_act_limit;
  wire [MBT_HEAT_W-1:0] mbt_lim_headroom =
      (mbt_lim_limit_use > mbt_lim_snap_use) ? mbt_lim_limit_use - mbt_lim_snap_use :
          {MBT_HEAT_W{1'b0}};

  reg [MBT_LIM_LAT-2:0] mbt_lim_valid_s;
  reg [MBT_REC_W-1:0] mbt_lim_rec_s1;
  reg [MBT_HEAT_W-1:0] mbt_lim_headroom_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_valid_s     <= {(MBT_LIM_LAT - 1) {1'b0}};
      mbt_lim_headroom_s1 <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_lim_valid_s <= {mbt_lim_valid_s[MBT_LIM_LAT-3:0], mbt_mod_rec_valid};
      if (mbt_mod_rec_valid) begin
        mbt_lim_headroom_s1 <= mbt_lim_headroom;
      end
    end
  end

  // One record at most is in flight, so the record waits in one register
  always @(posedge clk) begin
    if (mbt_mod_rec_valid) begin
      mbt_lim_rec_s1 <= mbt_mod_rec;
    end
  end

  // ==========================================================================
  // s1-s4: heat bound C(P)
  // ==========================================================================
  wire [MBT_LIM_BOUND_W-1:0] mbt_lim_bound_s5;

  mbt_lim_bound u_bound (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mbt_lim_headroom_s1   (mbt_lim_headroom_s1),
      .mbt_lim_act_recip     (mbt_lim_act_recip),
      .mbt_reg_cfg_heat_shift(mbt_reg_cfg_heat_shift),
      .mbt_lim_bound_s5      (mbt_lim_bound_s5)
  );

  // ==========================================================================
  // s5: caps affine in the previous final setpoint
  // ==========================================================================
  wire [MBT_LIM_BOUND_W-1:0] mbt_lim_heat_rest =
      (mbt_lim_bound_s5 > {1'b0, mbt_lim_fsnap}) ? mbt_lim_bound_s5 - {1'b0, mbt_lim_fsnap} :
          {MBT_LIM_BOUND_W{1'b0}};
  wire [MBT_BUDGET_W-1:0] mbt_lim_budget_rest =
      (mbt_lim_act_budget > mbt_lim_sum) ? mbt_lim_act_budget - mbt_lim_sum : {MBT_BUDGET_W{1'b0}};
  wire [MBT_MA_W-1:0] mbt_lim_ref_read = mbt_chk_safe ? mbt_lim_ref_low : mbt_lim_ref;
  wire [MBT_MA_W:0] mbt_lim_slew_top = {1'b0, mbt_lim_ref_read} + {1'b0, mbt_lim_act_up};

  reg [MBT_MA_W-1:0] mbt_lim_heat_cap_s6;
  reg [MBT_MA_W-1:0] mbt_lim_budget_cap_s6;
  reg [MBT_MA_W-1:0] mbt_lim_hi_s6;
  reg [MBT_MA_W-1:0] mbt_lim_lo_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_heat_cap_s6   <= {MBT_MA_W{1'b0}};
      mbt_lim_budget_cap_s6 <= {MBT_MA_W{1'b0}};
      mbt_lim_hi_s6         <= {MBT_MA_W{1'b0}};
      mbt_lim_lo_s6         <= {MBT_MA_W{1'b0}};
    end else if (mbt_lim_valid_s[4]) begin
      mbt_lim_heat_cap_s6 <= mbt_lim_heat_rest[MBT_LIM_BOUND_W-1] ? MA_FULL :
          mbt_lim_heat_rest[MBT_MA_W-1:0];
      mbt_lim_budget_cap_s6 <= (|mbt_lim_budget_rest[MBT_BUDGET_W-1:MBT_MA_W]) ? MA_FULL :
          mbt_lim_budget_rest[MBT_MA_W-1:0];
      mbt_lim_hi_s6 <= mbt_lim_slew_top[MBT_MA_W] ? MA_FULL : mbt_lim_slew_top[MBT_MA_W-1:0];
      mbt_lim_lo_s6 <= (mbt_lim_ref_read > mbt_lim_act_down) ? mbt_lim_ref_read - mbt_lim_act_down :
          {MBT_MA_W{1'b0}};
    end
  end

  // ==========================================================================
  // s6: slew window and upper caps
  // ==========================================================================
  wire [MBT_MA_W-1:0] mbt_lim_request = mbt_lim_rec_s1[MBT_REC_MAREQ_LSB+:MBT_MA_W];
  wire [MBT_MA_W-1:0] mbt_lim_raised =
      (mbt_lim_request < mbt_lim_lo_s6) ? mbt_lim_lo_s6 : mbt_lim_request;
  wire [MBT_MA_W-1:0] mbt_lim_slewed =
      (mbt_lim_raised > mbt_lim_hi_s6) ? mbt_lim_hi_s6 : mbt_lim_raised;
  wire [MBT_MA_W-1:0] mbt_lim_static_cap =
      (mbt_reg_cfg_ma_max < mbt_lim_act_pcap) ? mbt_reg_cfg_ma_max : mbt_lim_act_pcap;
  wire [MBT_MA_W-1:0] mbt_lim_state_cap =
      (mbt_lim_heat_cap_s6 < mbt_lim_budget_cap_s6) ? mbt_lim_heat_cap_s6 : mbt_lim_budget_cap_s6;

  // Upper cap that decides, the first in priority order on a tie
  wire mbt_lim_max_first = (mbt_reg_cfg_ma_max <= mbt_lim_act_pcap) &&
      (mbt_reg_cfg_ma_max <= mbt_lim_state_cap);
  wire mbt_lim_power_first = (mbt_lim_act_pcap <= mbt_lim_state_cap);
  wire mbt_lim_heat_first = (mbt_lim_heat_cap_s6 <= mbt_lim_budget_cap_s6);
  wire [MBT_FLG_BOUND_W-1:0] mbt_lim_upper_code =
      mbt_lim_max_first   ? MBT_BOUND_MAX :
      mbt_lim_power_first ? MBT_BOUND_POWER :
      mbt_lim_heat_first  ? MBT_BOUND_HEAT : MBT_BOUND_BUDGET;

  reg [MBT_MA_W-1:0] mbt_lim_slewed_s7;
  reg [MBT_MA_W-1:0] mbt_lim_upper_s7;
  reg [MBT_MA_W-1:0] mbt_lim_lo_s7;
  reg [MBT_FLG_BOUND_W-1:0] mbt_lim_upper_code_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_slewed_s7     <= {MBT_MA_W{1'b0}};
      mbt_lim_upper_s7      <= {MBT_MA_W{1'b0}};
      mbt_lim_lo_s7         <= {MBT_MA_W{1'b0}};
      mbt_lim_upper_code_s7 <= MBT_BOUND_NONE;
    end else if (mbt_lim_valid_s[5]) begin
      mbt_lim_slewed_s7 <= mbt_lim_slewed;
      mbt_lim_upper_s7 <= (mbt_lim_static_cap < mbt_lim_state_cap) ? mbt_lim_static_cap :
          mbt_lim_state_cap;
      mbt_lim_lo_s7 <= mbt_lim_lo_s6;
      mbt_lim_upper_code_s7 <= mbt_lim_upper_code;
    end
  end

  // ==========================================================================
  // s7: caps, then the floor
  // ==========================================================================
  wire [MBT_MA_W-1:0] mbt_lim_capped =
      (mbt_lim_slewed_s7 > mbt_lim_upper_s7) ? mbt_lim_upper_s7 : mbt_lim_slewed_s7;
  wire [MBT_MA_W-1:0] mbt_lim_result =
      (mbt_lim_capped < mbt_reg_cfg_ma_min) ? mbt_reg_cfg_ma_min : mbt_lim_capped;
  wire mbt_lim_cut = (mbt_lim_result < mbt_lim_lo_s7);
  wire [MBT_FLG_BOUND_W-1:0] mbt_lim_code =
      (mbt_lim_capped < mbt_reg_cfg_ma_min) ? MBT_BOUND_FLOOR :
      (mbt_lim_upper_s7 < mbt_lim_slewed_s7) ? mbt_lim_upper_code_s7 : MBT_BOUND_NONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_rec_valid <= 1'b0;
      mbt_lim_rec       <= {MBT_REC_W{1'b0}};
      mbt_lim_evt_valid <= 1'b0;
      mbt_lim_evt_code  <= MBT_EVT_NONE;
      mbt_lim_evt_seq   <= {MBT_SEQ_W{1'b0}};
      mbt_lim_evt_data  <= {MBT_EVT_DATA_W{1'b0}};
    end else begin
      mbt_lim_rec_valid <= mbt_lim_valid_s[6];
      mbt_lim_evt_valid <= mbt_lim_valid_s[6] && mbt_lim_cut;
      if (mbt_lim_valid_s[6]) begin
        mbt_lim_rec <= mbt_lim_rec_s1;
        mbt_lim_rec[MBT_REC_MALIM_LSB+:MBT_MA_W] <= mbt_lim_result;
        mbt_lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT] <= mbt_lim_cut ||
            mbt_lim_rec_s1[MBT_REC_FLAGS_LSB+MBT_FLG_CAP_CUT];
        mbt_lim_rec[MBT_REC_FLAGS_LSB+MBT_FLG_BOUND_LSB+:MBT_FLG_BOUND_W] <= mbt_lim_code;
        mbt_lim_evt_code <= MBT_EVT_CAP_CUT;
        mbt_lim_evt_seq <= mbt_lim_rec_s1[MBT_REC_SEQ_LSB+:MBT_SEQ_W];
        mbt_lim_evt_data <= {mbt_lim_request, mbt_lim_result};
      end
    end
  end

endmodule
