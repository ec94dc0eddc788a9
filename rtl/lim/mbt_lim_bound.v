// ============================================================================
// mbt_lim_bound.v : heat bound from headroom and reciprocal
// ============================================================================

module mbt_lim_bound (
    clk,
    rst_n,
    headroom,
    recip,
    shift,
    bound
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_HEAT_W-1:0] headroom;
  input wire [MBT_HEAT_RECIP_W-1:0] recip;
  input wire [5:0] shift;
  output reg [MBT_LIM_BOUND_W-1:0] bound;

  localparam PROD_W = MBT_HEAT_W + MBT_HEAT_RECIP_W;  // 80
  localparam WIDE_W = PROD_W + 23;  // product scaled by 2^23

  // --------------------------------------------------------------------------
  // Partial products, 16 x 16
  // --------------------------------------------------------------------------
  reg [31:0] prod_00_s1;
  reg [31:0] prod_01_s1;
  reg [31:0] prod_02_s1;
  reg [31:0] prod_10_s1;
  reg [31:0] prod_11_s1;
  reg [31:0] prod_12_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_00_s1 <= 32'd0;
      prod_01_s1 <= 32'd0;
      prod_02_s1 <= 32'd0;
      prod_10_s1 <= 32'd0;
      prod_11_s1 <= 32'd0;
      prod_12_s1 <= 32'd0;
    end else begin
      prod_00_s1 <= headroom[15:0] * recip[15:0];
      prod_01_s1 <= headroom[15:0] * recip[31:16];
      prod_02_s1 <= headroom[15:0] * recip[47:32];
      prod_10_s1 <= headroom[31:16] * recip[15:0];
      prod_11_s1 <= headroom[31:16] * recip[31:16];
      prod_12_s1 <= headroom[31:16] * recip[47:32];
    end
  end

  // --------------------------------------------------------------------------
  // Partial sums
  // --------------------------------------------------------------------------
  wire [32:0] col_1 = {1'b0, prod_01_s1} + {1'b0, prod_10_s1};
  wire [32:0] col_2 = {1'b0, prod_02_s1} + {1'b0, prod_11_s1};

  reg  [49:0] sum_low_s2;
  reg  [47:0] sum_high_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low_s2  <= 50'd0;
      sum_high_s2 <= 48'd0;
    end else begin
      sum_low_s2  <= {1'b0, col_1, 16'd0} + {18'd0, prod_00_s1};
      sum_high_s2 <= {prod_12_s1, 16'd0} + {15'd0, col_2};
    end
  end

  // --------------------------------------------------------------------------
  // Full product
  // --------------------------------------------------------------------------
  reg [PROD_W-1:0] prod_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_s3 <= {PROD_W{1'b0}};
    end else begin
      prod_s3 <= {sum_high_s2, 32'd0} + {30'd0, sum_low_s2};
    end
  end

  // --------------------------------------------------------------------------
  // Scale by 2^(s - 40) and saturate
  // --------------------------------------------------------------------------
  wire [       5:0] right_shift = 6'd63 - shift;
  wire [WIDE_W-1:0] scaled = {prod_s3, 23'd0} >> right_shift;
  wire              over = |scaled[WIDE_W-1:MBT_LIM_BOUND_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound <= {MBT_LIM_BOUND_W{1'b0}};
    end else begin
      bound <= over ? MBT_LIM_BOUND_MAX : scaled[MBT_LIM_BOUND_W-1:0];
    end
  end

endmodule
