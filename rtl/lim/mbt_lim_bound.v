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
  input wire [5:0] mbt_reg_cfg_heat_shift;
  output reg [MBT_LIM_BOUND_W-1:0] mbt_lim_bound_s5;

  localparam PROD_W = MBT_HEAT_W + MBT_HEAT_RECIP_W;  // 80
  localparam WIDE_W = PROD_W + 23;  // product scaled by 2^23

  // --------------------------------------------------------------------------
  // Partial products, 16 x 16
  // --------------------------------------------------------------------------
  reg [31:0] mbt_lim_prod_00_s2;
  reg [31:0] mbt_lim_prod_01_s2;
  reg [31:0] mbt_lim_prod_02_s2;
  reg [31:0] mbt_lim_prod_10_s2;
  reg [31:0] mbt_lim_prod_11_s2;
  reg [31:0] mbt_lim_prod_12_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_prod_00_s2 <= 32'd0;
      mbt_lim_prod_01_s2 <= 32'd0;
      mbt_lim_prod_02_s2 <= 32'd0;
      mbt_lim_prod_10_s2 <= 32'd0;
      mbt_lim_prod_11_s2 <= 32'd0;
      mbt_lim_prod_12_s2 <= 32'd0;
    end else begin
      mbt_lim_prod_00_s2 <= mbt_lim_headroom_s1[15:0] * mbt_lim_act_recip[15:0];
      mbt_lim_prod_01_s2 <= mbt_lim_headroom_s1[15:0] * mbt_lim_act_recip[31:16];
      mbt_lim_prod_02_s2 <= mbt_lim_headroom_s1[15:0] * mbt_lim_act_recip[47:32];
      mbt_lim_prod_10_s2 <= mbt_lim_headroom_s1[31:16] * mbt_lim_act_recip[15:0];
      mbt_lim_prod_11_s2 <= mbt_lim_headroom_s1[31:16] * mbt_lim_act_recip[31:16];
      mbt_lim_prod_12_s2 <= mbt_lim_headroom_s1[31:16] * mbt_lim_act_recip[47:32];
    end
  end

  // --------------------------------------------------------------------------
  // Partial sums
  // --------------------------------------------------------------------------
  wire [32:0] mbt_lim_col_1_s2 = {1'b0, mbt_lim_prod_01_s2} + {1'b0, mbt_lim_prod_10_s2};
  wire [32:0] mbt_lim_col_2_s2 = {1'b0, mbt_lim_prod_02_s2} + {1'b0, mbt_lim_prod_11_s2};

  reg  [49:0] mbt_lim_sum_low_s3;
  reg  [47:0] mbt_lim_sum_high_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_sum_low_s3  <= 50'd0;
      mbt_lim_sum_high_s3 <= 48'd0;
    end else begin
      mbt_lim_sum_low_s3  <= {1'b0, mbt_lim_col_1_s2, 16'd0} + {18'd0, mbt_lim_prod_00_s2};
      mbt_lim_sum_high_s3 <= {mbt_lim_prod_12_s2, 16'd0} + {15'd0, mbt_lim_col_2_s2};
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
      mbt_lim_prod_s4 <= {mbt_lim_sum_high_s3, 32'd0} + {30'd0, mbt_lim_sum_low_s3};
    end
  end

  // --------------------------------------------------------------------------
  // Scale by 2^(s - 40) and saturate
  // --------------------------------------------------------------------------
  wire [       5:0] mbt_lim_right_shift = 6'd63 - mbt_reg_cfg_heat_shift;
  wire [WIDE_W-1:0] mbt_lim_scaled_s4 = {mbt_lim_prod_s4, 23'd0} >> mbt_lim_right_shift;
  wire              mbt_lim_over_s4 = |mbt_lim_scaled_s4[WIDE_W-1:MBT_LIM_BOUND_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_lim_bound_s5 <= {MBT_LIM_BOUND_W{1'b0}};
    end else begin
      mbt_lim_bound_s5 <= mbt_lim_over_s4 ? MBT_LIM_BOUND_MAX :
          mbt_lim_scaled_s4[MBT_LIM_BOUND_W-1:0];
    end
  end

endmodule
