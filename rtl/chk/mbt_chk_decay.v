// ============================================================================
// mbt_chk_decay.v : checker heat decay, own partial-product order
// ============================================================================

module mbt_chk_decay (
    clk,
    rst_n,
    mbt_chk_decay_heat_s0,
    mbt_chk_decay_kcool_s0,
    mbt_chk_decay_heat_s3
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_HEAT_W-1:0] mbt_chk_decay_heat_s0;
  input wire [MBT_LIM_KCOOL_W-1:0] mbt_chk_decay_kcool_s0;
  output reg [MBT_HEAT_W-1:0] mbt_chk_decay_heat_s3;

  localparam HALF_W = MBT_LIM_LIMB_W;
  localparam PROD_W = 2 * HALF_W;
  localparam CARRY_W = 2;
  localparam COLUMN_W = HALF_W + CARRY_W;

  // ==========================================================================
  // s1: partial products
  // ==========================================================================
  // Only the upper halves of the low product and column reach bit 32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] mbt_chk_low_product_s0 = mbt_chk_decay_kcool_s0[HALF_W-1:0] *
      mbt_chk_decay_heat_s0[HALF_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PROD_W-1:0] mbt_chk_part_top_s1;
  reg [PROD_W-1:0] mbt_chk_part_cross_a_s1;
  reg [PROD_W-1:0] mbt_chk_part_cross_b_s1;
  reg [HALF_W-1:0] mbt_chk_part_low_s1;
  reg [MBT_HEAT_W-1:0] mbt_chk_heat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_part_top_s1     <= {PROD_W{1'b0}};
      mbt_chk_part_cross_a_s1 <= {PROD_W{1'b0}};
      mbt_chk_part_cross_b_s1 <= {PROD_W{1'b0}};
      mbt_chk_part_low_s1     <= {HALF_W{1'b0}};
      mbt_chk_heat_s1         <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_chk_part_top_s1 <= mbt_chk_decay_kcool_s0[MBT_LIM_KCOOL_W-1:HALF_W] *
          mbt_chk_decay_heat_s0[MBT_HEAT_W-1:HALF_W];
      mbt_chk_part_cross_a_s1 <= mbt_chk_decay_kcool_s0[HALF_W-1:0] *
          mbt_chk_decay_heat_s0[MBT_HEAT_W-1:HALF_W];
      mbt_chk_part_cross_b_s1 <= mbt_chk_decay_kcool_s0[MBT_LIM_KCOOL_W-1:HALF_W] *
          mbt_chk_decay_heat_s0[HALF_W-1:0];
      mbt_chk_part_low_s1 <= mbt_chk_low_product_s0[PROD_W-1:HALF_W];
      mbt_chk_heat_s1 <= mbt_chk_decay_heat_s0;
    end
  end

  // ==========================================================================
  // s2: upper halves and column carry
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COLUMN_W-1:0] mbt_chk_low_column_s1 =
      {{CARRY_W{1'b0}}, mbt_chk_part_cross_a_s1[HALF_W-1:0]} +
      {{CARRY_W{1'b0}}, mbt_chk_part_cross_b_s1[HALF_W-1:0]} +
      {{CARRY_W{1'b0}}, mbt_chk_part_low_s1};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PROD_W-1:0] mbt_chk_upper_s2;
  reg [CARRY_W-1:0] mbt_chk_carry_s2;
  reg [MBT_HEAT_W-1:0] mbt_chk_heat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_upper_s2 <= {PROD_W{1'b0}};
      mbt_chk_carry_s2 <= {CARRY_W{1'b0}};
      mbt_chk_heat_s2  <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_chk_upper_s2 <= mbt_chk_part_top_s1 +
          {{HALF_W{1'b0}}, mbt_chk_part_cross_a_s1[PROD_W-1:HALF_W]} +
          {{HALF_W{1'b0}}, mbt_chk_part_cross_b_s1[PROD_W-1:HALF_W]};
      mbt_chk_carry_s2 <= mbt_chk_low_column_s1[COLUMN_W-1:HALF_W];
      mbt_chk_heat_s2 <= mbt_chk_heat_s1;
    end
  end

  // ==========================================================================
  // s3: decayed heat
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_decay_heat_s3 <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_chk_decay_heat_s3 <= mbt_chk_heat_s2 - mbt_chk_upper_s2 -
          {{(MBT_HEAT_W - CARRY_W) {1'b0}}, mbt_chk_carry_s2};
    end
  end

endmodule
