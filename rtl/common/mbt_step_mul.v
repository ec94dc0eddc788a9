// ============================================================================
// mbt_step_mul.v : n and d times a step, modulo 2^32
// ============================================================================

module mbt_step_mul (
    clk,
    rst_n,
    count,
    lookahead,
    step,
    count_low,
    count_high,
    ahead_low,
    ahead_high
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Added to both low sums, for rounding at a binary point
  parameter [31:0] ROUND = 32'd0;

  localparam HALF_W = 16;
  localparam FULL_W = 2 * HALF_W;

  input wire clk;
  input wire rst_n;
  input wire [FULL_W-1:0] count;
  input wire [MBT_LOOKAHEAD_W-1:0] lookahead;
  input wire [FULL_W-1:0] step;
  output reg [FULL_W-1:0] count_low;
  output reg [HALF_W-1:0] count_high;
  output reg [FULL_W-1:0] ahead_low;
  output reg [HALF_W-1:0] ahead_high;

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  // Both products are needed modulo 2^32 only, so the product of the two
  // upper halves is never formed and the cross terms keep their low halves.
  reg [FULL_W-1:0] pp_ll_s1;
  reg [HALF_W-1:0] pp_lh_s1;
  reg [HALF_W-1:0] pp_hl_s1;
  reg [HALF_W+MBT_LOOKAHEAD_W-1:0] pp_dl_s1;
  reg [HALF_W-1:0] pp_dh_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_ll_s1 <= {FULL_W{1'b0}};
      pp_lh_s1 <= {HALF_W{1'b0}};
      pp_hl_s1 <= {HALF_W{1'b0}};
      pp_dl_s1 <= {(HALF_W + MBT_LOOKAHEAD_W) {1'b0}};
      pp_dh_s1 <= {HALF_W{1'b0}};
    end else begin
      pp_ll_s1 <= count[HALF_W-1:0] * step[HALF_W-1:0];
      pp_lh_s1 <= count[HALF_W-1:0] * step[FULL_W-1:HALF_W];
      pp_hl_s1 <= count[FULL_W-1:HALF_W] * step[HALF_W-1:0];
      pp_dl_s1 <= lookahead * step[HALF_W-1:0];
      pp_dh_s1 <= lookahead * step[FULL_W-1:HALF_W];
    end
  end

  // --------------------------------------------------------------------------
  // Partial sums, product = low + (high << 16)
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low  <= {FULL_W{1'b0}};
      count_high <= {HALF_W{1'b0}};
      ahead_low  <= {FULL_W{1'b0}};
      ahead_high <= {HALF_W{1'b0}};
    end else begin
      count_low  <= pp_ll_s1 + ROUND;
      count_high <= pp_lh_s1 + pp_hl_s1;
      ahead_low  <= {{(FULL_W - HALF_W - MBT_LOOKAHEAD_W) {1'b0}}, pp_dl_s1} + ROUND;
      ahead_high <= pp_dh_s1;
    end
  end

endmodule
