// ============================================================================
// chk_bound_free.sv : unconstrained heat bound for the safe proofs
// ============================================================================

// The heat bound only shapes the safe setpoint, which no safe-state
// property reads, so it is free in every cycle.
// The value is left undriven, and the setundef pass of the .sby script makes
// it a free value in every cycle, because read_slang drops the anyseq
// attribute.
module mbt_chk_bound (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] mbt_chk_headroom_s1,
    input  wire [47:0] mbt_chk_act_recip,
    input  wire [ 5:0] mbt_reg_cfg_heat_shift,
    output wire [16:0] mbt_chk_bound_s5
);

  (* anyseq *) reg [16:0] free_bound;

  assign mbt_chk_bound_s5 = free_bound;

endmodule
