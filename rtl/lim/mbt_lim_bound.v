// ============================================================================
// mbt_lim_bound.v : heat bound from headroom and reciprocal
// ============================================================================

module mbt_lim_bound (
    clk,
    rst_n,
    mbt_lim_headroom_s1,
    mbt_lim_act_recip,
    mbt_reg_cfg_heat_shift,
    mbt_lim_bound_s5
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_HEAT_W-1:0] mbt_lim_headroom_s1;
  input wire [MBT_HEAT_RECIP_W-1:0] mbt_lim_act_recip;
  input wire [MBT_LIM_SHIFT_W-1:0] mbt_reg_cfg_heat_shift;
  output reg [MBT_LIM_BOUND_W-1:0] mbt_lim_bound_s5;

  localparam LIMB_W = 16;
  localparam PART_W = 2 * LIMB_W;
  localparam COL_W = PART_W + 1;
  localparam LOW_W = COL_W + LIMB_W + 1;  // 50
  localparam HIGH_W = PART_W + LIMB_W;  // 48
  localparam PROD_W = MBT_HEAT_W + MBT_HEAT_RECIP_W;  // 80
  localparam SHIFT_MAX = (1 << MBT_LIM_SHIFT_W) - 1;
  localparam PAD_W = SHIFT_MAX - MBT_LIM_RECIP_FRAC;  // 2^(s - 40) as a right shift by 63 - s
  localparam WIDE_W = PROD_W + PAD_W;

  // --------------------------------------------------------------------------
  // Partial products of 16-bit limbs
  // --------------------------------------------------------------------------
  reg [PART_W-1:0] mbt_lim_prod_00_s2;
  reg [PART_W-1:0] mbt_lim_prod_01_s2;
  reg [PART_W-1:0] mbt_lim_prod_02_s2;
  reg [PART_W-1:0] mbt_lim_prod_10_s2;
  reg [PART_W-1:0] mbt_lim_prod_11_s2;
  reg [PART_W-1:0] mbt_lim_prod_12_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_prod_00_s2 <= {PART_W{1'b0}};
      mbt_lim_prod_01_s2 <= {PART_W{1'b0}};
      mbt_lim_prod_02_s2 <= {PART_W{1'b0}};
      mbt_lim_prod_10_s2 <= {PART_W{1'b0}};
      mbt_lim_prod_11_s2 <= {PART_W{1'b0}};
      mbt_lim_prod_12_s2 <= {PART_W{1'b0}};
    end else begin
      mbt_lim_prod_00_s2 <= mbt_lim_headroom_s1[0+:LIMB_W] * mbt_lim_act_recip[0+:LIMB_W];
      mbt_lim_prod_01_s2 <= mbt_lim_headroom_s1[0+:LIMB_W] * mbt_lim_act_recip[LIMB_W+:LIMB_W];
      mbt_lim_prod_02_s2 <= mbt_lim_headroom_s1[0+:LIMB_W] * mbt_lim_act_recip[2*LIMB_W+:LIMB_W];
      mbt_lim_prod_10_s2 <= mbt_lim_headroom_s1[LIMB_W+:LIMB_W] * mbt_lim_act_recip[0+:LIMB_W];
      mbt_lim_prod_11_s2 <= mbt_lim_headroom_s1[LIMB_W+:LIMB_W] * mbt_lim_act_recip[LIMB_W+:LIMB_W];
      mbt_lim_prod_12_s2 <= mbt_lim_headroom_s1[LIMB_W+:LIMB_W] * mbt_lim_act_recip[2*LIMB_W+:LIMB_W];
    end
  end

  // --------------------------------------------------------------------------
  // Partial sums
  // --------------------------------------------------------------------------
  wire [ COL_W-1:0] mbt_lim_col_1_s2 = {1'b0, mbt_lim_prod_01_s2} + {1'b0, mbt_lim_prod_10_s2};
  wire [ COL_W-1:0] mbt_lim_col_2_s2 = {1'b0, mbt_lim_prod_02_s2} + {1'b0, mbt_lim_prod_11_s2};

  reg  [ LOW_W-1:0] mbt_lim_sum_low_s3;
  reg  [HIGH_W-1:0] mbt_lim_sum_high_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_sum_low_s3  <= {LOW_W{1'b0}};
      mbt_lim_sum_high_s3 <= {HIGH_W{1'b0}};
    end else begin
      mbt_lim_sum_low_s3  <= {1'b0, mbt_lim_col_1_s2, {LIMB_W{1'b0}}} + {{(LOW_W - PART_W) {1'b0}}, mbt_lim_prod_00_s2};
      mbt_lim_sum_high_s3 <= {mbt_lim_prod_12_s2, {LIMB_W{1'b0}}} + {{(HIGH_W - COL_W) {1'b0}}, mbt_lim_col_2_s2};
    end
  end

  // --------------------------------------------------------------------------
  // Full product
  // --------------------------------------------------------------------------
  reg [PROD_W-1:0] mbt_lim_prod_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_prod_s4 <= {PROD_W{1'b0}};
    end else begin
      mbt_lim_prod_s4 <= {mbt_lim_sum_high_s3, {PART_W{1'b0}}} +
          {{(PROD_W - LOW_W) {1'b0}}, mbt_lim_sum_low_s3};
    end
  end

  // --------------------------------------------------------------------------
  // Scale by 2^(s - 40) and saturate
  // --------------------------------------------------------------------------
  wire [MBT_LIM_SHIFT_W-1:0] mbt_lim_right_shift = SHIFT_MAX[MBT_LIM_SHIFT_W-1:0] - mbt_reg_cfg_heat_shift;
  wire [WIDE_W-1:0] mbt_lim_scaled_s4 = {mbt_lim_prod_s4, {PAD_W{1'b0}}} >> mbt_lim_right_shift;
  wire mbt_lim_over_s4 = |mbt_lim_scaled_s4[WIDE_W-1:MBT_LIM_BOUND_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_bound_s5 <= {MBT_LIM_BOUND_W{1'b0}};
    end else begin
      mbt_lim_bound_s5 <= mbt_lim_over_s4 ? MBT_LIM_BOUND_MAX :
          mbt_lim_scaled_s4[MBT_LIM_BOUND_W-1:0];
    end
  end

endmodule
