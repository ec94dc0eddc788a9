// ============================================================================
// heat_limb_formal.sv : proof harness, heat products from their limbs
// ============================================================================

module heat_limb_formal (
    input wire [ 7:0] KV,
    input wire [15:0] KHEAT,
    input wire [15:0] setpoint
);

  wire [23:0] heat_k_free = {8'd0, KV} * KHEAT;
  wire [63:0] HEAT_K = {40'd0, heat_k_free};

  `include "heat_limbs.svh"

  always @(*) begin
`ifdef LIM_LIMBS
    assert (lim_limbs(setpoint));
`endif
`ifdef CHK_LIMBS
    assert (chk_limbs(setpoint));
`endif
  end

endmodule
