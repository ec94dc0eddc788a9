// ============================================================================
// heat_bound_free.sv : heat bound abstraction for the heat proofs
// ============================================================================

// Stands in for mbt_lim_bound or mbt_chk_bound, named by HEAT_BOUND_MODULE
// in the .sby script. The 80-bit product of the real pipeline stalls the
// induction, so each cycle takes a free value under the contract that
// lim_bound.sby proves of both pipelines for the same coefficients,
// K x bound <= headroom x 2^s, and shifts it through four registers, the
// latency of the real pipeline. Every bound it gives obeys the contract
// against the headroom of four cycles earlier, and every such bound can
// occur, so the abstraction only adds behaviour. The harnesses state the
// contract of each register as an assertion, which keeps the induction
// short.
// free_bound has no driver here. The proof script makes it a cut point
// before any optimization, because read_slang ignores the anyseq attribute
// and an undriven net would otherwise be optimized as undefined.
// The port names follow the unit, the checker's when HEAT_BOUND_CHK is set.
// Without BOUND_K the harness states the contract, because K is then free.
`ifdef HEAT_BOUND_CHK
`define HEAT_BOUND_HEADROOM mbt_chk_headroom_s1
`define HEAT_BOUND_RECIP mbt_chk_act_recip
`define HEAT_BOUND_OUT mbt_chk_bound_s5
`else
`define HEAT_BOUND_HEADROOM mbt_lim_headroom_s1
`define HEAT_BOUND_RECIP mbt_lim_act_recip
`define HEAT_BOUND_OUT mbt_lim_bound_s5
`endif

module `HEAT_BOUND_MODULE (
    clk,
    rst_n,
    `HEAT_BOUND_HEADROOM,
    `HEAT_BOUND_RECIP,
    mbt_reg_cfg_heat_shift,
    `HEAT_BOUND_OUT
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_HEAT_W-1:0] `HEAT_BOUND_HEADROOM;
  input wire [MBT_HEAT_RECIP_W-1:0] `HEAT_BOUND_RECIP;
  input wire [5:0] mbt_reg_cfg_heat_shift;
  output wire [MBT_LIM_BOUND_W-1:0] `HEAT_BOUND_OUT;

  wire [MBT_LIM_BOUND_W-1:0] free_bound;

  reg  [MBT_LIM_BOUND_W-1:0] bound_d1;
  reg  [MBT_LIM_BOUND_W-1:0] bound_d2;
  reg  [MBT_LIM_BOUND_W-1:0] bound_d3;
  reg  [MBT_LIM_BOUND_W-1:0] bound_d4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_d1 <= {MBT_LIM_BOUND_W{1'b0}};
      bound_d2 <= {MBT_LIM_BOUND_W{1'b0}};
      bound_d3 <= {MBT_LIM_BOUND_W{1'b0}};
      bound_d4 <= {MBT_LIM_BOUND_W{1'b0}};
    end else begin
      bound_d1 <= free_bound;
      bound_d2 <= bound_d1;
      bound_d3 <= bound_d2;
      bound_d4 <= bound_d3;
    end
  end

  assign `HEAT_BOUND_OUT = bound_d4;

`ifdef BOUND_K
  // contract on the value as it enters
  wire [63:0] bound_heat = 64'd`BOUND_K * {47'd0, free_bound};
  wire [63:0] headroom_scaled = {32'd0, `HEAT_BOUND_HEADROOM} << mbt_reg_cfg_heat_shift;

  always @(*) begin
    assume (bound_heat <= headroom_scaled);
  end
`endif

endmodule
