// ============================================================================
// mbt_crc32_step.v : CRC-32 register update for one 32-bit word
// ============================================================================

module mbt_crc32_step (
    input  wire [31:0] crc_in,
    input  wire [31:0] data,
    output wire [31:0] crc_out
);

  // Reflected generator, bit i holds the coefficient of X^(31-i)
  localparam [31:0] POLY_REFLECTED = 32'hEDB88320;
  localparam STEPS = 32;

  // The register is an element of F2[X]/G in reflected bit order. Absorbing a
  // word adds it to the register and multiplies the sum by X^32 mod G. Each
  // pass of the loop is one multiplication by X with reduction mod G, as
  // derived in "Finite fields the practical side (1)", slide "Back to
  // multiplication: the F2^n case". With the reflection the X^31 coefficient
  // sits at bit 0, so the shift is to the right. The loop has constant bounds
  // and unrolls into a fixed XOR network.
  reg [31:0] mbt_crc32_product;
  integer    k;

  always @(*) begin
    mbt_crc32_product = crc_in ^ data;
    for (k = 0; k < STEPS; k = k + 1) begin
      mbt_crc32_product = (mbt_crc32_product >> 1) ^ (mbt_crc32_product[0] ? POLY_REFLECTED : 32'h0);
    end
  end

  assign crc_out = mbt_crc32_product;

endmodule
