// ============================================================================
// mbt_chk_bound.v : checker heat bound, own product and scaling
// ============================================================================

module mbt_chk_bound (
    clk,
    rst_n,
    mbt_chk_headroom_s1,
    mbt_chk_act_recip,
    mbt_reg_cfg_heat_shift,
    mbt_chk_bound_s5
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_HEAT_W-1:0] mbt_chk_headroom_s1;
  input wire [MBT_HEAT_RECIP_W-1:0] mbt_chk_act_recip;
  input wire [MBT_HEAT_SHIFT_W-1:0] mbt_reg_cfg_heat_shift;
  output reg [MBT_CHK_BOUND_W-1:0] mbt_chk_bound_s5;

  localparam LIMB_W = 18;
  localparam PROD_W = MBT_HEAT_W + MBT_HEAT_RECIP_W;  // 80
  localparam ROOM_1_W = MBT_HEAT_W - LIMB_W;  // 14
  localparam RECIP_2_W = MBT_HEAT_RECIP_W - 2 * LIMB_W;  // 12
  localparam PART_00_W = 2 * LIMB_W;
  localparam PART_02_W = RECIP_2_W + LIMB_W;
  localparam PART_10_W = LIMB_W + ROOM_1_W;
  localparam PART_12_W = RECIP_2_W + ROOM_1_W;
  localparam ROW_0_W = LIMB_W + MBT_HEAT_RECIP_W;  // 66
  localparam ROW_1_W = MBT_HEAT_W - LIMB_W + MBT_HEAT_RECIP_W;  // 62
  localparam WIDE_W = PROD_W + (1 << MBT_HEAT_SHIFT_W) - 1;  // product scaled by 2^63
  localparam SCALE_LSB = MBT_CHK_RECIP_FRAC;

  // --------------------------------------------------------------------------
  // Limb products, 18-bit limbs from the least significant end
  // --------------------------------------------------------------------------
  wire [LIMB_W-1:0] mbt_chk_room_0_s1 = mbt_chk_headroom_s1[LIMB_W-1:0];
  wire [ROOM_1_W-1:0] mbt_chk_room_1_s1 = mbt_chk_headroom_s1[MBT_HEAT_W-1:LIMB_W];
  wire [LIMB_W-1:0] mbt_chk_recip_0 = mbt_chk_act_recip[LIMB_W-1:0];
  wire [LIMB_W-1:0] mbt_chk_recip_1 = mbt_chk_act_recip[2*LIMB_W-1:LIMB_W];
  wire [RECIP_2_W-1:0] mbt_chk_recip_2 = mbt_chk_act_recip[MBT_HEAT_RECIP_W-1:2*LIMB_W];

  wire [PART_00_W-1:0] mbt_chk_part_00_s1 = mbt_chk_recip_0 * mbt_chk_room_0_s1;
  wire [PART_00_W-1:0] mbt_chk_part_01_s1 = mbt_chk_recip_1 * mbt_chk_room_0_s1;
  wire [PART_02_W-1:0] mbt_chk_part_02_s1 = mbt_chk_recip_2 * mbt_chk_room_0_s1;
  wire [PART_10_W-1:0] mbt_chk_part_10_s1 = mbt_chk_recip_0 * mbt_chk_room_1_s1;
  wire [PART_10_W-1:0] mbt_chk_part_11_s1 = mbt_chk_recip_1 * mbt_chk_room_1_s1;
  wire [PART_12_W-1:0] mbt_chk_part_12_s1 = mbt_chk_recip_2 * mbt_chk_room_1_s1;

  reg [PART_00_W-1:0] mbt_chk_part_00_s2;
  reg [PART_00_W-1:0] mbt_chk_part_01_s2;
  reg [PART_02_W-1:0] mbt_chk_part_02_s2;
  reg [PART_10_W-1:0] mbt_chk_part_10_s2;
  reg [PART_10_W-1:0] mbt_chk_part_11_s2;
  reg [PART_12_W-1:0] mbt_chk_part_12_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_part_00_s2 <= {PART_00_W{1'b0}};
      mbt_chk_part_01_s2 <= {PART_00_W{1'b0}};
      mbt_chk_part_02_s2 <= {PART_02_W{1'b0}};
      mbt_chk_part_10_s2 <= {PART_10_W{1'b0}};
      mbt_chk_part_11_s2 <= {PART_10_W{1'b0}};
      mbt_chk_part_12_s2 <= {PART_12_W{1'b0}};
    end else begin
      mbt_chk_part_00_s2 <= mbt_chk_part_00_s1;
      mbt_chk_part_01_s2 <= mbt_chk_part_01_s1;
      mbt_chk_part_02_s2 <= mbt_chk_part_02_s1;
      mbt_chk_part_10_s2 <= mbt_chk_part_10_s1;
      mbt_chk_part_11_s2 <= mbt_chk_part_11_s1;
      mbt_chk_part_12_s2 <= mbt_chk_part_12_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Row sums, one per headroom limb
  // --------------------------------------------------------------------------
  reg [ROW_0_W-1:0] mbt_chk_row_0_s3;
  reg [ROW_1_W-1:0] mbt_chk_row_1_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_row_0_s3 <= {ROW_0_W{1'b0}};
      mbt_chk_row_1_s3 <= {ROW_1_W{1'b0}};
    end else begin
      mbt_chk_row_0_s3 <= {mbt_chk_part_02_s2, {(2 * LIMB_W) {1'b0}}} +
          {{(ROW_0_W - LIMB_W - PART_00_W) {1'b0}}, mbt_chk_part_01_s2, {LIMB_W{1'b0}}} +
          {{(ROW_0_W - PART_00_W) {1'b0}}, mbt_chk_part_00_s2};
      mbt_chk_row_1_s3 <= {mbt_chk_part_12_s2, {(2 * LIMB_W) {1'b0}}} +
          {{(ROW_1_W - LIMB_W - PART_10_W) {1'b0}}, mbt_chk_part_11_s2, {LIMB_W{1'b0}}} +
          {{(ROW_1_W - PART_10_W) {1'b0}}, mbt_chk_part_10_s2};
    end
  end

  // --------------------------------------------------------------------------
  // Full product
  // --------------------------------------------------------------------------
  reg [PROD_W-1:0] mbt_chk_prod_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_prod_s4 <= {PROD_W{1'b0}};
    end else begin
      mbt_chk_prod_s4 <= {mbt_chk_row_1_s3, {LIMB_W{1'b0}}} +
          {{(PROD_W - ROW_0_W) {1'b0}}, mbt_chk_row_0_s3};
    end
  end

  // --------------------------------------------------------------------------
  // Scale up by 2^s, keep the bits from 2^40 and saturate
  // --------------------------------------------------------------------------
  // The bits below 2^40 are the dropped fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] mbt_chk_scaled_s4 =
      {{(WIDE_W - PROD_W) {1'b0}}, mbt_chk_prod_s4} << mbt_reg_cfg_heat_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire mbt_chk_over_s4 = |mbt_chk_scaled_s4[WIDE_W-1:SCALE_LSB+MBT_CHK_BOUND_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_bound_s5 <= {MBT_CHK_BOUND_W{1'b0}};
    end else begin
      mbt_chk_bound_s5 <= mbt_chk_over_s4 ? MBT_CHK_BOUND_MAX :
          mbt_chk_scaled_s4[SCALE_LSB+:MBT_CHK_BOUND_W];
    end
  end

endmodule
