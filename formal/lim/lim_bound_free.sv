// ============================================================================
// lim_bound_free.sv : heat bound abstraction for the cap proofs
// ============================================================================

// The 80-bit product of the real bound pipeline stalls the induction, so the
// bound is a free value, constrained by the contract that lim_bound.sby
// proves for the same coefficients: K x bound <= headroom x 2^s, with the
// headroom of four cycles earlier. The abstraction only adds behaviour.
// free_bound has no driver here. The proof script makes it a cut point
// before any optimization, because read_slang ignores the anyseq attribute
// and an undriven net would otherwise be optimized as undefined.
module mbt_lim_bound (
    clk,
    rst_n,
    headroom,
    recip,
    shift,
    bound
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_HEAT_W-1:0] headroom;
  input wire [MBT_HEAT_RECIP_W-1:0] recip;
  input wire [5:0] shift;
  output wire [MBT_LIM_BOUND_W-1:0] bound;

  wire [MBT_LIM_BOUND_W-1:0] free_bound;

  assign bound = free_bound;

  // headroom as it entered the pipeline
  reg [MBT_HEAT_W-1:0] headroom_d1;
  reg [MBT_HEAT_W-1:0] headroom_d2;
  reg [MBT_HEAT_W-1:0] headroom_d3;
  reg [MBT_HEAT_W-1:0] headroom_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_d1 <= {MBT_HEAT_W{1'b0}};
      headroom_d2 <= {MBT_HEAT_W{1'b0}};
      headroom_d3 <= {MBT_HEAT_W{1'b0}};
      headroom_d4 <= {MBT_HEAT_W{1'b0}};
    end else begin
      headroom_d1 <= headroom;
      headroom_d2 <= headroom_d1;
      headroom_d3 <= headroom_d2;
      headroom_d4 <= headroom_d3;
    end
  end

  wire [63:0] bound_heat = 64'd`BOUND_K * {47'd0, free_bound};
  wire [63:0] headroom_scaled = {32'd0, headroom_d4} << shift;

  always @(*) begin
    assume (bound_heat <= headroom_scaled);
  end

endmodule
