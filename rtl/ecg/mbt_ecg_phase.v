// ============================================================================
// mbt_ecg_phase.v : cardiac phase and weight of each record
// ============================================================================

module mbt_ecg_phase (
    clk,
    rst_n,
    mbt_reg_cfg_ecg_enable,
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
    mbt_ecg_rec_commit,
    mbt_ecg_state,
    mbt_ecg_timer_a,
    mbt_ecg_set_recip,
    mbt_ecg_set_lead,
    mbt_ecg_rec_valid,
    mbt_ecg_rec_phase,
    mbt_ecg_rec_weight,
    mbt_ecg_rec_gated
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_ecg_enable;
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
  input wire mbt_ecg_rec_commit;
  input wire [MBT_ECG_ST_W-1:0] mbt_ecg_state;
  input wire [MBT_ECG_TIME_W-1:0] mbt_ecg_timer_a;
  input wire [MBT_ECG_RECIP_W-1:0] mbt_ecg_set_recip;
  input wire [MBT_ECG_LEAD_W-1:0] mbt_ecg_set_lead;
  output reg mbt_ecg_rec_valid;
  output reg [MBT_PHASE_W-1:0] mbt_ecg_rec_phase;
  output reg [MBT_Q15_W-1:0] mbt_ecg_rec_weight;
  output reg mbt_ecg_rec_gated;

  localparam ELAPSED_W = MBT_ECG_ELAPSED_W;
  localparam PHASE_W = MBT_PHASE_W;
  localparam HALF_W = 16;
  localparam LOW_W = ELAPSED_W - HALF_W;  // 17, low part of E
  localparam PERIOD_LOW_W = 18;
  localparam PERIOD_HIGH_W = MBT_PERIOD_W - PERIOD_LOW_W;
  localparam WINDOW_W = 47;  // bits 62 to 16 of E x R
  localparam [PHASE_W-1:0] PHASE_ONE = 16'd1;
  localparam [MBT_Q15_W-1:0] ONE = MBT_Q15_ONE;

  // ==========================================================================
  // Lookahead time
  // ==========================================================================
  // d and VIEW_PERIOD change only with no record in flight, so their product
  // is formed continuously two cycles behind them.
  reg [MBT_LOOKAHEAD_W+PERIOD_LOW_W-1:0] mbt_ecg_ahead_low;
  reg [MBT_LOOKAHEAD_W+PERIOD_HIGH_W-1:0] mbt_ecg_ahead_high;
  reg [ELAPSED_W-1:0] mbt_ecg_ahead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_ahead_low  <= {(MBT_LOOKAHEAD_W + PERIOD_LOW_W) {1'b0}};
      mbt_ecg_ahead_high <= {(MBT_LOOKAHEAD_W + PERIOD_HIGH_W) {1'b0}};
      mbt_ecg_ahead      <= {ELAPSED_W{1'b0}};
    end else begin
      mbt_ecg_ahead_low <= mbt_reg_cfg_lookahead * mbt_reg_cfg_view_period[PERIOD_LOW_W-1:0];
      mbt_ecg_ahead_high <= mbt_reg_cfg_lookahead *
          mbt_reg_cfg_view_period[MBT_PERIOD_W-1:PERIOD_LOW_W];
      mbt_ecg_ahead <= {{(ELAPSED_W - MBT_LOOKAHEAD_W - PERIOD_LOW_W) {1'b0}}, mbt_ecg_ahead_low} +
          {mbt_ecg_ahead_high, {PERIOD_LOW_W{1'b0}}};
    end
  end

  // ==========================================================================
  // Active copies
  // ==========================================================================
  reg                        mbt_ecg_act_gate;
  reg  [        PHASE_W-1:0] mbt_ecg_act_start;
  reg  [        PHASE_W-1:0] mbt_ecg_act_end;
  reg  [        PHASE_W-1:0] mbt_ecg_act_ramp;
  reg  [      MBT_Q15_W-1:0] mbt_ecg_act_floor;
  reg  [MBT_ECG_SLOPE_W-1:0] mbt_ecg_act_slope;
  wire                       mbt_ecg_commit;
  wire                       mbt_ecg_take;

  assign mbt_ecg_commit = mbt_ang_rec_valid && mbt_ecg_rec_commit;
  assign mbt_ecg_take   = mbt_reg_cfg_load || mbt_ecg_commit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_act_gate  <= 1'b0;
      mbt_ecg_act_start <= {PHASE_W{1'b0}};
      mbt_ecg_act_end   <= {PHASE_W{1'b0}};
      mbt_ecg_act_ramp  <= {PHASE_W{1'b0}};
      mbt_ecg_act_floor <= {MBT_Q15_W{1'b0}};
      mbt_ecg_act_slope <= {MBT_ECG_SLOPE_W{1'b0}};
    end else if (mbt_ecg_take) begin
      mbt_ecg_act_gate  <= mbt_reg_shd_ecg_gate;
      mbt_ecg_act_start <= mbt_reg_shd_ecg_start;
      mbt_ecg_act_end   <= mbt_reg_shd_ecg_end;
      mbt_ecg_act_ramp  <= mbt_reg_shd_ecg_ramp;
      mbt_ecg_act_floor <= mbt_reg_shd_ecg_floor;
      mbt_ecg_act_slope <= mbt_reg_drv_ecg_slope;
    end
  end

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  reg [MBT_ECG_LAT-1:1] mbt_ecg_valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_valid_pipe <= {(MBT_ECG_LAT - 1) {1'b0}};
    end else begin
      mbt_ecg_valid_pipe <= {mbt_ecg_valid_pipe[MBT_ECG_LAT-2:1], mbt_ang_rec_valid};
    end
  end

  // ==========================================================================
  // Stage 1: E, state and set of the record
  // ==========================================================================
  // The record takes these once. They hold until the next record, which is
  // at least MBT_ECG_II cycles away, so the later stages read them directly.
  // With the ECG enable off the record sees the cleared timer and set.
  reg  [      ELAPSED_W-1:0] mbt_ecg_elapsed_s1;
  reg  [MBT_ECG_RECIP_W-1:0] mbt_ecg_recip_s1;
  reg  [ MBT_ECG_LEAD_W-1:0] mbt_ecg_lead_s1;
  reg                        mbt_ecg_gated_s1;
  wire                       mbt_ecg_gate_use;
  wire [ MBT_ECG_TIME_W-1:0] mbt_ecg_a_use;

  assign mbt_ecg_gate_use = mbt_ecg_commit ? mbt_reg_shd_ecg_gate : mbt_ecg_act_gate;
  assign mbt_ecg_a_use = mbt_reg_cfg_ecg_enable ? mbt_ecg_timer_a : {MBT_ECG_TIME_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_elapsed_s1 <= {ELAPSED_W{1'b0}};
      mbt_ecg_recip_s1   <= {MBT_ECG_RECIP_W{1'b0}};
      mbt_ecg_lead_s1    <= {MBT_ECG_LEAD_W{1'b0}};
      mbt_ecg_gated_s1   <= 1'b0;
    end else if (mbt_ang_rec_valid) begin
      mbt_ecg_elapsed_s1 <= {1'b0, mbt_ecg_a_use} + mbt_ecg_ahead;
      mbt_ecg_recip_s1 <= mbt_reg_cfg_ecg_enable ? mbt_ecg_set_recip : {MBT_ECG_RECIP_W{1'b0}};
      mbt_ecg_lead_s1 <= mbt_reg_cfg_ecg_enable ? mbt_ecg_set_lead : {MBT_ECG_LEAD_W{1'b0}};
      mbt_ecg_gated_s1   <= mbt_reg_cfg_ecg_enable && (mbt_ecg_state == MBT_ECG_ST_GATING) &&
          mbt_ecg_gate_use;
    end
  end

  // Window of the record, from the new copies when it carries the commit
  reg [        PHASE_W-1:0] mbt_ecg_start_s1;
  reg [        PHASE_W-1:0] mbt_ecg_end_s1;
  reg [        PHASE_W-1:0] mbt_ecg_ramp_s1;
  reg [      MBT_Q15_W-1:0] mbt_ecg_floor_s1;
  reg [MBT_ECG_SLOPE_W-1:0] mbt_ecg_slope_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_start_s1 <= {PHASE_W{1'b0}};
      mbt_ecg_end_s1   <= {PHASE_W{1'b0}};
      mbt_ecg_ramp_s1  <= {PHASE_W{1'b0}};
      mbt_ecg_floor_s1 <= {MBT_Q15_W{1'b0}};
      mbt_ecg_slope_s1 <= {MBT_ECG_SLOPE_W{1'b0}};
    end else if (mbt_ang_rec_valid) begin
      mbt_ecg_start_s1 <= mbt_ecg_commit ? mbt_reg_shd_ecg_start : mbt_ecg_act_start;
      mbt_ecg_end_s1   <= mbt_ecg_commit ? mbt_reg_shd_ecg_end : mbt_ecg_act_end;
      mbt_ecg_ramp_s1  <= mbt_ecg_commit ? mbt_reg_shd_ecg_ramp : mbt_ecg_act_ramp;
      mbt_ecg_floor_s1 <= mbt_ecg_commit ? mbt_reg_shd_ecg_floor : mbt_ecg_act_floor;
      mbt_ecg_slope_s1 <= mbt_ecg_commit ? mbt_reg_drv_ecg_slope : mbt_ecg_act_slope;
    end
  end

  // Window terms of the record, settled from stage s2 on
  reg [  PHASE_W-1:0] mbt_ecg_win_len;
  reg [  PHASE_W-1:0] mbt_ecg_win_last;
  reg [MBT_Q15_W-1:0] mbt_ecg_win_margin;
  reg                 mbt_ecg_win_floor_one;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_win_len       <= {PHASE_W{1'b0}};
      mbt_ecg_win_last      <= {PHASE_W{1'b0}};
      mbt_ecg_win_margin    <= {MBT_Q15_W{1'b0}};
      mbt_ecg_win_floor_one <= 1'b0;
    end else begin
      mbt_ecg_win_len       <= mbt_ecg_end_s1 - mbt_ecg_start_s1;
      mbt_ecg_win_last      <= mbt_ecg_end_s1 - PHASE_ONE;
      mbt_ecg_win_margin    <= ONE - mbt_ecg_floor_s1;
      mbt_ecg_win_floor_one <= (mbt_ecg_floor_s1 >= ONE);
    end
  end

  // ==========================================================================
  // Stages 2 to 4: E x R from 17 x 16 partial products
  // ==========================================================================
  // Bits of pp0 below 16 and of pp3 above 29 never reach the phase.
  localparam HIGH_W = WINDOW_W - 1;

  wire [LOW_W-1:0] mbt_ecg_e_low;
  wire [HALF_W-1:0] mbt_ecg_e_high;
  wire [HALF_W-1:0] mbt_ecg_r_low;
  wire [HALF_W-1:0] mbt_ecg_r_high;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_W+HALF_W-1:0] mbt_ecg_pp0;
  wire [2*HALF_W-1:0] mbt_ecg_pp3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LOW_W-1:0] mbt_ecg_pp0_s2;
  reg [LOW_W+HALF_W-1:0] mbt_ecg_pp1_s2;
  reg [2*HALF_W-1:0] mbt_ecg_pp2_s2;
  reg [HIGH_W-HALF_W-1:0] mbt_ecg_pp3_s2;

  assign mbt_ecg_e_low  = mbt_ecg_elapsed_s1[LOW_W-1:0];
  assign mbt_ecg_e_high = mbt_ecg_elapsed_s1[ELAPSED_W-1:LOW_W];
  assign mbt_ecg_r_low  = mbt_ecg_recip_s1[HALF_W-1:0];
  assign mbt_ecg_r_high = mbt_ecg_recip_s1[MBT_ECG_RECIP_W-1:HALF_W];
  assign mbt_ecg_pp0    = mbt_ecg_e_low * mbt_ecg_r_low;
  assign mbt_ecg_pp3    = mbt_ecg_e_high * mbt_ecg_r_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_pp0_s2 <= {LOW_W{1'b0}};
      mbt_ecg_pp1_s2 <= {(LOW_W + HALF_W) {1'b0}};
      mbt_ecg_pp2_s2 <= {(2 * HALF_W) {1'b0}};
      mbt_ecg_pp3_s2 <= {(HIGH_W - HALF_W) {1'b0}};
    end else begin
      mbt_ecg_pp0_s2 <= mbt_ecg_pp0[LOW_W+HALF_W-1:HALF_W];
      mbt_ecg_pp1_s2 <= mbt_ecg_e_low * mbt_ecg_r_high;
      mbt_ecg_pp2_s2 <= mbt_ecg_e_high * mbt_ecg_r_low;
      mbt_ecg_pp3_s2 <= mbt_ecg_pp3[HIGH_W-HALF_W-1:0];
    end
  end

  // E_low x R (pp0 + pp1 << 16) from bit 16 up, and E_high x R (pp2 + pp3
  // << 16) up to bit 45, which lands on bit 62 of the product
  reg [LOW_W+HALF_W:0] mbt_ecg_low_s3;
  reg [HIGH_W-HALF_W-1:0] mbt_ecg_high_msb_s3;
  reg [HALF_W-1:0] mbt_ecg_high_lsb_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_low_s3      <= {(LOW_W + HALF_W + 1) {1'b0}};
      mbt_ecg_high_msb_s3 <= {(HIGH_W - HALF_W) {1'b0}};
      mbt_ecg_high_lsb_s3 <= {HALF_W{1'b0}};
    end else begin
      mbt_ecg_low_s3 <= {1'b0, mbt_ecg_pp1_s2} + {{(HALF_W + 1) {1'b0}}, mbt_ecg_pp0_s2};
      mbt_ecg_high_msb_s3 <= mbt_ecg_pp3_s2 +
          {{(HIGH_W - 2 * HALF_W) {1'b0}}, mbt_ecg_pp2_s2[2*HALF_W-1:HALF_W]};
      mbt_ecg_high_lsb_s3 <= mbt_ecg_pp2_s2[HALF_W-1:0];
    end
  end

  // P = E_low x R + (E_high x R) << 17, bits 62 to 16. Bit 16 comes from
  // E_low x R alone, and nothing above bit 62 reaches the phase.
  wire [  HIGH_W-1:0] mbt_ecg_low_part;
  wire [  HIGH_W-1:0] mbt_ecg_high_part;
  reg  [WINDOW_W-1:0] mbt_ecg_prod_s4;

  assign mbt_ecg_low_part  = {{(HIGH_W - LOW_W - HALF_W) {1'b0}}, mbt_ecg_low_s3[LOW_W+HALF_W:1]};
  assign mbt_ecg_high_part = {mbt_ecg_high_msb_s3, mbt_ecg_high_lsb_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_prod_s4 <= {WINDOW_W{1'b0}};
    end else begin
      mbt_ecg_prod_s4 <= {mbt_ecg_low_part + mbt_ecg_high_part, mbt_ecg_low_s3[0]};
    end
  end

  // ==========================================================================
  // Stage 5: phase
  // ==========================================================================
  // The bits above the phase are whole beats ahead and are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WINDOW_W-1:0] mbt_ecg_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ PHASE_W-1:0] mbt_ecg_phase_s5;

  assign mbt_ecg_shifted = mbt_ecg_prod_s4 >> mbt_ecg_lead_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_phase_s5 <= {PHASE_W{1'b0}};
    end else begin
      mbt_ecg_phase_s5 <= mbt_ecg_shifted[PHASE_W-1:0];
    end
  end

  // ==========================================================================
  // Stage 6: window test and distance c
  // ==========================================================================
  // Both distances are 1 to 2^16, a difference of 0 standing for 2^16.
  // Outside the window their minimum is at most 2^15.
  wire [       PHASE_W-1:0] mbt_ecg_pos;
  wire [       PHASE_W-1:0] mbt_ecg_after;
  wire [       PHASE_W-1:0] mbt_ecg_before;
  wire [MBT_ECG_DIST_W-1:0] mbt_ecg_after_wide;
  wire [MBT_ECG_DIST_W-1:0] mbt_ecg_before_wide;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_ECG_DIST_W-1:0] mbt_ecg_dist;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                       mbt_ecg_inside_s6;
  reg  [       PHASE_W-1:0] mbt_ecg_dist_s6;

  assign mbt_ecg_pos = mbt_ecg_phase_s5 - mbt_ecg_start_s1;
  assign mbt_ecg_after = mbt_ecg_phase_s5 - mbt_ecg_win_last;
  assign mbt_ecg_before = mbt_ecg_start_s1 - mbt_ecg_phase_s5;
  assign mbt_ecg_after_wide = {(mbt_ecg_after == {PHASE_W{1'b0}}), mbt_ecg_after};
  assign mbt_ecg_before_wide = {(mbt_ecg_before == {PHASE_W{1'b0}}), mbt_ecg_before};
  assign mbt_ecg_dist        = (mbt_ecg_after_wide < mbt_ecg_before_wide) ? mbt_ecg_after_wide :
      mbt_ecg_before_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_inside_s6 <= 1'b0;
      mbt_ecg_dist_s6   <= {PHASE_W{1'b0}};
    end else begin
      mbt_ecg_inside_s6 <= (mbt_ecg_pos < mbt_ecg_win_len);
      mbt_ecg_dist_s6   <= mbt_ecg_dist[PHASE_W-1:0];
    end
  end

  // ==========================================================================
  // Stage 7: ramp product K x c
  // ==========================================================================
  // The low half of K_low x c lies below the binary point of x.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*HALF_W-1:0] mbt_ecg_kc_low;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                 mbt_ecg_near_s7;
  reg  [  HALF_W-1:0] mbt_ecg_kc_low_s7;
  reg  [2*HALF_W-1:0] mbt_ecg_kc_high_s7;

  assign mbt_ecg_kc_low = mbt_ecg_slope_s1[HALF_W-1:0] * mbt_ecg_dist_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_near_s7    <= 1'b0;
      mbt_ecg_kc_low_s7  <= {HALF_W{1'b0}};
      mbt_ecg_kc_high_s7 <= {(2 * HALF_W) {1'b0}};
    end else begin
      mbt_ecg_near_s7    <= (mbt_ecg_dist_s6 <= mbt_ecg_ramp_s1);
      mbt_ecg_kc_low_s7  <= mbt_ecg_kc_low[2*HALF_W-1:HALF_W];
      mbt_ecg_kc_high_s7 <= mbt_ecg_slope_s1[MBT_ECG_SLOPE_W-1:HALF_W] * mbt_ecg_dist_s6;
    end
  end

  // ==========================================================================
  // Stage 8: weight
  // ==========================================================================
  // x = floor(K c / 2^16). The ramp value 2^15 - x is used only below the
  // margin 2^15 - F, where it fits 16 bits and lies above the floor.
  wire [   2*HALF_W:0] mbt_ecg_drop;
  wire                 mbt_ecg_at_floor;
  wire [MBT_Q15_W-1:0] mbt_ecg_ramp_weight;
  reg  [MBT_Q15_W-1:0] mbt_ecg_weight_sel;

  assign mbt_ecg_drop = {1'b0, mbt_ecg_kc_high_s7} + {{(HALF_W + 1) {1'b0}}, mbt_ecg_kc_low_s7};
  assign mbt_ecg_at_floor = (mbt_ecg_drop >= {{(HALF_W + 1) {1'b0}}, mbt_ecg_win_margin});
  assign mbt_ecg_ramp_weight = ONE - mbt_ecg_drop[MBT_Q15_W-1:0];

  always @* begin
    if (!mbt_ecg_gated_s1 || mbt_ecg_inside_s6 || mbt_ecg_win_floor_one) begin
      mbt_ecg_weight_sel = ONE;
    end else if (mbt_ecg_near_s7 && !mbt_ecg_at_floor) begin
      mbt_ecg_weight_sel = mbt_ecg_ramp_weight;
    end else begin
      mbt_ecg_weight_sel = mbt_ecg_floor_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ecg_rec_valid  <= 1'b0;
      mbt_ecg_rec_phase  <= {PHASE_W{1'b0}};
      mbt_ecg_rec_weight <= {MBT_Q15_W{1'b0}};
      mbt_ecg_rec_gated  <= 1'b0;
    end else begin
      mbt_ecg_rec_valid <= mbt_ecg_valid_pipe[MBT_ECG_LAT-1];
      if (mbt_ecg_valid_pipe[MBT_ECG_LAT-1]) begin
        mbt_ecg_rec_phase  <= mbt_ecg_phase_s5;
        mbt_ecg_rec_weight <= mbt_ecg_weight_sel;
        mbt_ecg_rec_gated  <= mbt_ecg_gated_s1;
      end
    end
  end

endmodule
