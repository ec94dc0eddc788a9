// ============================================================================
// crc32_step_free.sv : unconstrained CRC step for the link proofs
// ============================================================================

// No property of the link proofs reads a CRC byte and no control decision
// depends on one, so the step is replaced by a free value. This keeps the
// XOR network out of the solver, and the abstraction can only add behaviour.
// The value is left undriven, and the setundef pass of the .sby script makes
// it a free value in every cycle, because read_slang drops the anyseq
// attribute.
module mbt_crc32_step (
    input  wire [31:0] crc_in,
    input  wire [31:0] data,
    output wire [31:0] crc_out
);

  (* anyseq *) reg [31:0] free_value;

  assign crc_out = free_value;

endmodule
