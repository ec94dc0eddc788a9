// ============================================================================
// mbt_lim_decay.v : anode heat decay h - (h * k_cool >> 32)
// ============================================================================

module mbt_lim_decay (
    clk,
    rst_n,
    mbt_lim_decay_heat_s0,
    mbt_lim_decay_kcool_s0,
    mbt_lim_decay_heat_s3
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_HEAT_W-1:0] mbt_lim_decay_heat_s0;
  input wire [MBT_LIM_KCOOL_W-1:0] mbt_lim_decay_kcool_s0;
  output reg [MBT_HEAT_W-1:0] mbt_lim_decay_heat_s3;

  localparam HALF_W = MBT_LIM_LIMB_W;
  localparam PROD_W = 2 * HALF_W;
  localparam LOW_W = PROD_W + HALF_W + 1;

  // ==========================================================================
  // s1: partial products
  // ==========================================================================
  reg [PROD_W-1:0] mbt_lim_prod_hh_s1;
  reg [PROD_W-1:0] mbt_lim_prod_hl_s1;
  reg [PROD_W-1:0] mbt_lim_prod_lh_s1;
  reg [PROD_W-1:0] mbt_lim_prod_ll_s1;
  reg [MBT_HEAT_W-1:0] mbt_lim_heat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_prod_hh_s1 <= {PROD_W{1'b0}};
      mbt_lim_prod_hl_s1 <= {PROD_W{1'b0}};
      mbt_lim_prod_lh_s1 <= {PROD_W{1'b0}};
      mbt_lim_prod_ll_s1 <= {PROD_W{1'b0}};
      mbt_lim_heat_s1    <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_lim_prod_hh_s1 <= mbt_lim_decay_heat_s0[MBT_HEAT_W-1:HALF_W] *
          mbt_lim_decay_kcool_s0[MBT_LIM_KCOOL_W-1:HALF_W];
      mbt_lim_prod_hl_s1 <= mbt_lim_decay_heat_s0[MBT_HEAT_W-1:HALF_W] *
          mbt_lim_decay_kcool_s0[HALF_W-1:0];
      mbt_lim_prod_lh_s1 <= mbt_lim_decay_heat_s0[HALF_W-1:0] *
          mbt_lim_decay_kcool_s0[MBT_LIM_KCOOL_W-1:HALF_W];
      mbt_lim_prod_ll_s1 <= mbt_lim_decay_heat_s0[HALF_W-1:0] * mbt_lim_decay_kcool_s0[HALF_W-1:0];
      mbt_lim_heat_s1 <= mbt_lim_decay_heat_s0;
    end
  end

  // ==========================================================================
  // s2: carry of the low half
  // ==========================================================================
  // Only the carry into bit 32 is kept, the low 32 bits are dropped
  wire [PROD_W:0] mbt_lim_mid_sum_s1 = {1'b0, mbt_lim_prod_hl_s1} + {1'b0, mbt_lim_prod_lh_s1};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_W-1:0] mbt_lim_low_sum_s1 = {mbt_lim_mid_sum_s1, {HALF_W{1'b0}}} +
      {{(HALF_W + 1) {1'b0}}, mbt_lim_prod_ll_s1};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PROD_W-1:0] mbt_lim_prod_hh_s2;
  reg [HALF_W:0] mbt_lim_carry_s2;
  reg [MBT_HEAT_W-1:0] mbt_lim_heat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_prod_hh_s2 <= {PROD_W{1'b0}};
      mbt_lim_carry_s2   <= {(HALF_W + 1) {1'b0}};
      mbt_lim_heat_s2    <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_lim_prod_hh_s2 <= mbt_lim_prod_hh_s1;
      mbt_lim_carry_s2   <= mbt_lim_low_sum_s1[LOW_W-1:PROD_W];
      mbt_lim_heat_s2    <= mbt_lim_heat_s1;
    end
  end

  // ==========================================================================
  // s3: decayed heat
  // ==========================================================================
  // Cooling never exceeds the heat because k_cool is below one
  wire [MBT_HEAT_W-1:0] mbt_lim_cooling_s2 = mbt_lim_prod_hh_s2 +
      {{(PROD_W - HALF_W - 1) {1'b0}}, mbt_lim_carry_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_decay_heat_s3 <= {MBT_HEAT_W{1'b0}};
    end else begin
      mbt_lim_decay_heat_s3 <= mbt_lim_heat_s2 - mbt_lim_cooling_s2;
    end
  end

endmodule
