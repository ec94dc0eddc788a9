// ============================================================================
// mbt_mod_exp2.v : power of two by table and quadratic correction
// ============================================================================

module mbt_mod_exp2 (
    clk,
    rst_n,
    mbt_mod_exp2_x,
    mbt_mod_exp2_mant,
    mbt_mod_exp2_int
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_mod_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_MOD_X_W-1:0] mbt_mod_exp2_x;
  output reg [MBT_MOD_MANT_W-1:0] mbt_mod_exp2_mant;
  output reg [MBT_MOD_INT_W-1:0] mbt_mod_exp2_int;

  localparam SEG_W = 6;
  localparam OFS_W = 10;
  localparam TAB_W = 17;
  localparam C1_W = 17;
  localparam C2_W = 14;
  localparam [C1_W-1:0] C1 = 17'd90852;  // round(ln 2 * 2^17)
  localparam [C2_W-1:0] C2 = 14'd15743;  // round((ln 2)^2 / 2 * 2^16)
  localparam LIN_W = OFS_W + C1_W;
  localparam SQ_W = 2 * OFS_W;
  localparam QUAD_W = 19;
  localparam POLY_W = 18;
  localparam PROD_W = TAB_W + POLY_W;
  localparam [LIN_W:0] POLY_HALF = 28'h000_8000;
  localparam [POLY_W-1:0] POLY_ONE = 18'h2_0000;
  localparam [PROD_W-1:0] MANT_HALF = 35'h0_0002_0000;

  // --------------------------------------------------------------------------
  // Stage 1: table, linear term, square
  // --------------------------------------------------------------------------
  wire [        TAB_W-1:0] mbt_mod_exp2_entry;
  reg  [        TAB_W-1:0] mbt_mod_exp2_entry_s1;
  reg  [        LIN_W-1:0] mbt_mod_exp2_lin_s1;
  // The two low bits of the square are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [         SQ_W-1:0] mbt_mod_exp2_sq_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [MBT_MOD_INT_W-1:0] mbt_mod_exp2_int_s1;

  mbt_mod_exp2_rom u_rom (
      .index(mbt_mod_exp2_x[MBT_MOD_XFRAC-1:MBT_MOD_XFRAC-SEG_W]),
      .value(mbt_mod_exp2_entry)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_exp2_entry_s1 <= {TAB_W{1'b0}};
      mbt_mod_exp2_lin_s1   <= {LIN_W{1'b0}};
      mbt_mod_exp2_sq_s1    <= {SQ_W{1'b0}};
      mbt_mod_exp2_int_s1   <= {MBT_MOD_INT_W{1'b0}};
    end else begin
      mbt_mod_exp2_entry_s1 <= mbt_mod_exp2_entry;
      mbt_mod_exp2_lin_s1   <= mbt_mod_exp2_x[OFS_W-1:0] * C1;
      mbt_mod_exp2_sq_s1    <= mbt_mod_exp2_x[OFS_W-1:0] * mbt_mod_exp2_x[OFS_W-1:0];
      mbt_mod_exp2_int_s1   <= mbt_mod_exp2_x[MBT_MOD_X_W-1:MBT_MOD_XFRAC];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: square term
  // --------------------------------------------------------------------------
  // The product keeps bits 31:13 only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  SQ_W-2+C2_W-1:0] mbt_mod_exp2_quad;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        TAB_W-1:0] mbt_mod_exp2_entry_s2;
  reg  [        LIN_W-1:0] mbt_mod_exp2_lin_s2;
  reg  [       QUAD_W-1:0] mbt_mod_exp2_quad_s2;
  reg  [MBT_MOD_INT_W-1:0] mbt_mod_exp2_int_s2;

  assign mbt_mod_exp2_quad = mbt_mod_exp2_sq_s1[SQ_W-1:2] * C2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_exp2_entry_s2 <= {TAB_W{1'b0}};
      mbt_mod_exp2_lin_s2   <= {LIN_W{1'b0}};
      mbt_mod_exp2_quad_s2  <= {QUAD_W{1'b0}};
      mbt_mod_exp2_int_s2   <= {MBT_MOD_INT_W{1'b0}};
    end else begin
      mbt_mod_exp2_entry_s2 <= mbt_mod_exp2_entry_s1;
      mbt_mod_exp2_lin_s2   <= mbt_mod_exp2_lin_s1;
      mbt_mod_exp2_quad_s2  <= mbt_mod_exp2_quad[13+QUAD_W-1:13];
      mbt_mod_exp2_int_s2   <= mbt_mod_exp2_int_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: polynomial
  // --------------------------------------------------------------------------
  // The sum keeps bits 27:16 only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          LIN_W:0] mbt_mod_exp2_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        TAB_W-1:0] mbt_mod_exp2_entry_s3;
  reg  [       POLY_W-1:0] mbt_mod_exp2_poly_s3;
  reg  [MBT_MOD_INT_W-1:0] mbt_mod_exp2_int_s3;

  assign mbt_mod_exp2_sum = {1'b0, mbt_mod_exp2_lin_s2} +
      {{(LIN_W + 1 - QUAD_W) {1'b0}}, mbt_mod_exp2_quad_s2} + POLY_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_exp2_entry_s3 <= {TAB_W{1'b0}};
      mbt_mod_exp2_poly_s3  <= {POLY_W{1'b0}};
      mbt_mod_exp2_int_s3   <= {MBT_MOD_INT_W{1'b0}};
    end else begin
      mbt_mod_exp2_entry_s3 <= mbt_mod_exp2_entry_s2;
      mbt_mod_exp2_poly_s3  <= POLY_ONE + {6'd0, mbt_mod_exp2_sum[LIN_W:16]};
      mbt_mod_exp2_int_s3   <= mbt_mod_exp2_int_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Stages 4 and 5: mantissa
  // --------------------------------------------------------------------------
  // The rounded mantissa keeps bits 33:18 only, because it stays below 2.0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       PROD_W-1:0] mbt_mod_exp2_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       PROD_W-1:0] mbt_mod_exp2_prod_s4;
  reg  [MBT_MOD_INT_W-1:0] mbt_mod_exp2_int_s4;

  assign mbt_mod_exp2_round = mbt_mod_exp2_prod_s4 + MANT_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_exp2_prod_s4 <= {PROD_W{1'b0}};
      mbt_mod_exp2_int_s4  <= {MBT_MOD_INT_W{1'b0}};
      mbt_mod_exp2_mant    <= {MBT_MOD_MANT_W{1'b0}};
      mbt_mod_exp2_int     <= {MBT_MOD_INT_W{1'b0}};
    end else begin
      mbt_mod_exp2_prod_s4 <= mbt_mod_exp2_entry_s3 * mbt_mod_exp2_poly_s3;
      mbt_mod_exp2_int_s4  <= mbt_mod_exp2_int_s3;
      mbt_mod_exp2_mant    <= mbt_mod_exp2_round[18+MBT_MOD_MANT_W-1:18];
      mbt_mod_exp2_int     <= mbt_mod_exp2_int_s4;
    end
  end

endmodule
