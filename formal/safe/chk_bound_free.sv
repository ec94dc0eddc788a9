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
    input  wire [31:0] headroom,
    input  wire [47:0] recip,
    input  wire [ 5:0] shift,
    output wire [16:0] bound
);

  (* anyseq *) reg [16:0] free_bound;

  assign bound = free_bound;

endmodule
