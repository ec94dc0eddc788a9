// ============================================================================
// mbt_sincos.v : sin 2theta and cos 2theta pipeline
// ============================================================================

module mbt_sincos (
    clk,
    rst_n,
    mbt_ang_sincos_in_valid,
    mbt_ang_sincos_in_angle,
    mbt_ang_sincos_out_valid,
    mbt_ang_sincos_out_sin2,
    mbt_ang_sincos_out_cos2
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_ang_sincos_in_valid;
  input wire [MBT_ANGLE_W-1:0] mbt_ang_sincos_in_angle;
  output reg mbt_ang_sincos_out_valid;
  output reg signed [MBT_TRIG_W-1:0] mbt_ang_sincos_out_sin2;
  output reg signed [MBT_TRIG_W-1:0] mbt_ang_sincos_out_cos2;

  localparam QUAD_W = 17;  // position within a quarter of the 2theta wave
  localparam FRAC_W = 9;
  localparam BASE_W = 15;
  localparam SLOPE_W = 7;
  localparam PROD_W = SLOPE_W + FRAC_W;
  localparam [PROD_W-1:0] PROD_HALF = 16'd256;
  localparam [QUAD_W:0] QUARTER = 18'h20000;

  // --------------------------------------------------------------------------
  // Stage 1: quadrant and mirrored position
  // --------------------------------------------------------------------------
  // Doubling the angle drops its top bit, so the next two bits give the
  // quadrant of 2theta and the QUAD_W bits below them the position in it.
  wire [     1:0] mbt_ang_quadrant;
  wire [QUAD_W:0] mbt_ang_position;
  wire [QUAD_W:0] mbt_ang_mirror;

  reg             mbt_ang_valid_s1;
  reg  [     1:0] mbt_ang_quadrant_s1;
  reg  [QUAD_W:0] mbt_ang_position_s1;
  reg  [QUAD_W:0] mbt_ang_mirror_s1;

  // The top bit is a whole turn of 2theta and is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            mbt_ang_turn;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_ang_turn     = mbt_ang_sincos_in_angle[MBT_ANGLE_W-1];
  assign mbt_ang_quadrant = mbt_ang_sincos_in_angle[QUAD_W+1:QUAD_W];
  assign mbt_ang_position = {1'b0, mbt_ang_sincos_in_angle[QUAD_W-1:0]};
  assign mbt_ang_mirror   = QUARTER - mbt_ang_position;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_valid_s1    <= 1'b0;
      mbt_ang_quadrant_s1 <= 2'd0;
      mbt_ang_position_s1 <= {(QUAD_W + 1) {1'b0}};
      mbt_ang_mirror_s1   <= {(QUAD_W + 1) {1'b0}};
    end else begin
      mbt_ang_valid_s1    <= mbt_ang_sincos_in_valid;
      mbt_ang_quadrant_s1 <= mbt_ang_quadrant;
      mbt_ang_position_s1 <= mbt_ang_position;
      mbt_ang_mirror_s1   <= mbt_ang_mirror;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: table and slope product
  // --------------------------------------------------------------------------
  wire [ BASE_W-1:0] mbt_ang_direct_base;
  wire [SLOPE_W-1:0] mbt_ang_direct_slope;
  wire [ BASE_W-1:0] mbt_ang_mirror_base;
  wire [SLOPE_W-1:0] mbt_ang_mirror_slope;

  // The fraction bits of the rounded products are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PROD_W-1:0] mbt_ang_direct_prod;
  wire [ PROD_W-1:0] mbt_ang_mirror_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                mbt_ang_valid_s2;
  reg  [        1:0] mbt_ang_quadrant_s2;
  reg  [ BASE_W-1:0] mbt_ang_direct_base_s2;
  reg  [ BASE_W-1:0] mbt_ang_mirror_base_s2;
  reg  [SLOPE_W-1:0] mbt_ang_direct_step_s2;
  reg  [SLOPE_W-1:0] mbt_ang_mirror_step_s2;

  mbt_sincos_rom u_direct_rom (
      .index(mbt_ang_position_s1[QUAD_W:FRAC_W]),
      .base (mbt_ang_direct_base),
      .slope(mbt_ang_direct_slope)
  );

  mbt_sincos_rom u_mirror_rom (
      .index(mbt_ang_mirror_s1[QUAD_W:FRAC_W]),
      .base (mbt_ang_mirror_base),
      .slope(mbt_ang_mirror_slope)
  );

  assign mbt_ang_direct_prod = mbt_ang_direct_slope * mbt_ang_position_s1[FRAC_W-1:0] + PROD_HALF;
  assign mbt_ang_mirror_prod = mbt_ang_mirror_slope * mbt_ang_mirror_s1[FRAC_W-1:0] + PROD_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_valid_s2       <= 1'b0;
      mbt_ang_quadrant_s2    <= 2'd0;
      mbt_ang_direct_base_s2 <= {BASE_W{1'b0}};
      mbt_ang_mirror_base_s2 <= {BASE_W{1'b0}};
      mbt_ang_direct_step_s2 <= {SLOPE_W{1'b0}};
      mbt_ang_mirror_step_s2 <= {SLOPE_W{1'b0}};
    end else begin
      mbt_ang_valid_s2       <= mbt_ang_valid_s1;
      mbt_ang_quadrant_s2    <= mbt_ang_quadrant_s1;
      mbt_ang_direct_base_s2 <= mbt_ang_direct_base;
      mbt_ang_mirror_base_s2 <= mbt_ang_mirror_base;
      mbt_ang_direct_step_s2 <= mbt_ang_direct_prod[PROD_W-1:FRAC_W];
      mbt_ang_mirror_step_s2 <= mbt_ang_mirror_prod[PROD_W-1:FRAC_W];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: interpolate and unfold the quadrant
  // --------------------------------------------------------------------------
  wire signed [MBT_TRIG_W-1:0] mbt_ang_direct_value;
  wire signed [MBT_TRIG_W-1:0] mbt_ang_mirror_value;

  assign mbt_ang_direct_value = $signed(
      {1'b0, mbt_ang_direct_base_s2}
  ) + $signed(
      {9'd0, mbt_ang_direct_step_s2}
  );
  assign mbt_ang_mirror_value = $signed(
      {1'b0, mbt_ang_mirror_base_s2}
  ) + $signed(
      {9'd0, mbt_ang_mirror_step_s2}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_ang_sincos_out_valid <= 1'b0;
      mbt_ang_sincos_out_sin2  <= {MBT_TRIG_W{1'b0}};
      mbt_ang_sincos_out_cos2  <= {MBT_TRIG_W{1'b0}};
    end else begin
      mbt_ang_sincos_out_valid <= mbt_ang_valid_s2;
      case (mbt_ang_quadrant_s2)
        2'd0: begin
          mbt_ang_sincos_out_sin2 <= mbt_ang_direct_value;
          mbt_ang_sincos_out_cos2 <= mbt_ang_mirror_value;
        end
        2'd1: begin
          mbt_ang_sincos_out_sin2 <= mbt_ang_mirror_value;
          mbt_ang_sincos_out_cos2 <= -mbt_ang_direct_value;
        end
        2'd2: begin
          mbt_ang_sincos_out_sin2 <= -mbt_ang_direct_value;
          mbt_ang_sincos_out_cos2 <= -mbt_ang_mirror_value;
        end
        default: begin
          mbt_ang_sincos_out_sin2 <= -mbt_ang_mirror_value;
          mbt_ang_sincos_out_cos2 <= mbt_ang_direct_value;
        end
      endcase
    end
  end

endmodule
