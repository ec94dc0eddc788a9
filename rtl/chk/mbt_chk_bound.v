// ============================================================================
// mbt_chk_bound.v : checker heat bound, own product and scaling
// ============================================================================

module mbt_chk_bound (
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
  `include "mbt_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_HEAT_W-1:0] headroom;
  input wire [MBT_HEAT_RECIP_W-1:0] recip;
  input wire [5:0] shift;
  output reg [MBT_CHK_BOUND_W-1:0] bound;

  localparam LIMB_W = 18;
  localparam PROD_W = MBT_HEAT_W + MBT_HEAT_RECIP_W;  // 80
  localparam ROW_0_W = LIMB_W + MBT_HEAT_RECIP_W;  // 66
  localparam ROW_1_W = MBT_HEAT_W - LIMB_W + MBT_HEAT_RECIP_W;  // 62
  localparam WIDE_W = PROD_W + 63;  // product scaled by 2^63
  localparam SCALE_LSB = MBT_CHK_RECIP_FRAC;

  // --------------------------------------------------------------------------
  // Limb products, 18-bit limbs from the least significant end
  // --------------------------------------------------------------------------
  wire [LIMB_W-1:0] room_0 = headroom[LIMB_W-1:0];
  wire [MBT_HEAT_W-LIMB_W-1:0] room_1 = headroom[MBT_HEAT_W-1:LIMB_W];
  wire [LIMB_W-1:0] recip_0 = recip[LIMB_W-1:0];
  wire [LIMB_W-1:0] recip_1 = recip[2*LIMB_W-1:LIMB_W];
  wire [MBT_HEAT_RECIP_W-2*LIMB_W-1:0] recip_2 = recip[MBT_HEAT_RECIP_W-1:2*LIMB_W];

  wire [35:0] part_00 = recip_0 * room_0;
  wire [35:0] part_01 = recip_1 * room_0;
  wire [29:0] part_02 = recip_2 * room_0;
  wire [31:0] part_10 = recip_0 * room_1;
  wire [31:0] part_11 = recip_1 * room_1;
  wire [25:0] part_12 = recip_2 * room_1;

  reg [35:0] part_00_s1;
  reg [35:0] part_01_s1;
  reg [29:0] part_02_s1;
  reg [31:0] part_10_s1;
  reg [31:0] part_11_s1;
  reg [25:0] part_12_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_00_s1 <= 36'd0;
      part_01_s1 <= 36'd0;
      part_02_s1 <= 30'd0;
      part_10_s1 <= 32'd0;
      part_11_s1 <= 32'd0;
      part_12_s1 <= 26'd0;
    end else begin
      part_00_s1 <= part_00;
      part_01_s1 <= part_01;
      part_02_s1 <= part_02;
      part_10_s1 <= part_10;
      part_11_s1 <= part_11;
      part_12_s1 <= part_12;
    end
  end

  // --------------------------------------------------------------------------
  // Row sums, one per headroom limb
  // --------------------------------------------------------------------------
  reg [ROW_0_W-1:0] row_0_s2;
  reg [ROW_1_W-1:0] row_1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_0_s2 <= {ROW_0_W{1'b0}};
      row_1_s2 <= {ROW_1_W{1'b0}};
    end else begin
      row_0_s2 <= {part_02_s1, 36'd0} + {12'd0, part_01_s1, 18'd0} + {30'd0, part_00_s1};
      row_1_s2 <= {part_12_s1, 36'd0} + {12'd0, part_11_s1, 18'd0} + {30'd0, part_10_s1};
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
      prod_s3 <= {row_1_s2, {LIMB_W{1'b0}}} + {{(PROD_W - ROW_0_W) {1'b0}}, row_0_s2};
    end
  end

  // --------------------------------------------------------------------------
  // Scale up by 2^s, keep the bits from 2^40 and saturate
  // --------------------------------------------------------------------------
  // The bits below 2^40 are the dropped fraction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] scaled = {{(WIDE_W - PROD_W) {1'b0}}, prod_s3} << shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire over = |scaled[WIDE_W-1:SCALE_LSB+MBT_CHK_BOUND_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound <= {MBT_CHK_BOUND_W{1'b0}};
    end else begin
      bound <= over ? MBT_CHK_BOUND_MAX : scaled[SCALE_LSB+:MBT_CHK_BOUND_W];
    end
  end

endmodule
