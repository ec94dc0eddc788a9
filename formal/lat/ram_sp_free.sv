// ============================================================================
// ram_sp_free.sv : RAM with free read data for the latency proofs
// ============================================================================

// No latency proof reads a stored value, so read data is free in every
// cycle. Valid timing never depends on it, which the proofs confirm.
// The value is left undriven, and the setundef pass of the .sby script makes
// it a free value in every cycle, because read_slang drops the anyseq
// attribute.
module mbt_ram_sp #(
    parameter DEPTH  = 4096,
    parameter WIDTH  = 32,
    parameter ADDR_W = 12
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  (* anyseq *) reg [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
