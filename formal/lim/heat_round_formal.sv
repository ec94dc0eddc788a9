// ============================================================================
// heat_round_formal.sv : proof harness, rounding of the heat bound
// ============================================================================

module heat_round_formal (
    input wire [15:0] cap,
    input wire [15:0] fin,
    input wire [31:0] room,
    input wire [31:0] heat_limit,
    input wire [23:0] free_k,
    input wire [ 5:0] free_shift
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

`ifdef FREE_COEFFICIENTS
  // every K = kV x k_heat and every s that the registers can hold
  wire [63:0] HEAT_K = {40'd0, free_k};
  wire [ 5:0] SHIFT = free_shift;

  `include "heat_terms.svh"
`else
  `include "heat_proof.svh"
`endif

  // Steps of the argument, one task each. A task proves its own step and
  // assumes the steps before it, which the earlier tasks prove.
  localparam STEP_MUL = 0;  // K x as the sum of its shifted terms
  localparam STEP_DIST = 1;  // distributive law of the partial sums, one step per set bit
  localparam STEP_ORDER = STEP_DIST + 24;  // c <= f orders the partial sums, one step per set bit
  localparam STEP_SPLIT = STEP_ORDER + 24;  // K (c + f) = K c + K f
  localparam STEP_FLOOR = STEP_SPLIT + 1;  // the sum of two floors is at most the floor of the sum
  localparam STEP_SCALE = STEP_FLOOR + 1;  // K (c + f) <= room 2^s bounds the floor
  localparam STEP_ROUND = STEP_SCALE + 1;  // the rounding used by the heat harnesses
  localparam STEP_MONO = STEP_ROUND + 1;  // heat rises with the setpoint

`define ROUND_CHECK(step, expr) \
  begin if ((step) == `ROUND_STEP) assert (expr); else if ((step) < `ROUND_STEP) assume (expr); end

  // ==========================================================================
  // K x as a sum of shifted terms, one per set bit of K
  // ==========================================================================
  wire [16:0] sum = {1'b0, cap} + {1'b0, fin};

  function automatic [63:0] term(input [16:0] x, input integer position);
    term = HEAT_K[position] ? {47'd0, x} << position : 64'd0;
  endfunction

  // A clear bit of a fixed K adds nothing, so its check is the one of the
  // set bit below it and belongs to the same step. With K free every bit
  // is a step of its own.
  function integer set_bits(input integer top);
    integer b;
    begin
      set_bits = 0;
`ifdef FREE_COEFFICIENTS
      set_bits = top + 1;
`else
      for (b = 0; b <= top; b = b + 1) set_bits = set_bits + HEAT_K[b];
`endif
    end
  endfunction

  wire [63:0] partial_cap[0:24];
  wire [63:0] partial_fin[0:24];
  wire [63:0] partial_sum[0:24];

  assign partial_cap[0] = 64'd0;
  assign partial_fin[0] = 64'd0;
  assign partial_sum[0] = 64'd0;

  genvar i;
  generate
    for (i = 0; i < 24; i = i + 1) begin : g_bit
      assign partial_cap[i+1] = partial_cap[i] + term({1'b0, cap}, i);
      assign partial_fin[i+1] = partial_fin[i] + term({1'b0, fin}, i);
      assign partial_sum[i+1] = partial_sum[i] + term(sum, i);

      always @(*) begin
        `ROUND_CHECK(STEP_DIST + set_bits(i) - 1, partial_sum[i+1] == partial_cap[i+1] + partial_fin[i+1])
        if (cap <= fin) `ROUND_CHECK(set_bits(i) == 0 ? STEP_MUL : STEP_ORDER + set_bits(i) - 1, partial_cap[i+1] <= partial_fin[i+1])
      end
    end
  endgenerate

  // ==========================================================================
  // Products, split, floor and scale
  // ==========================================================================
  wire [63:0] product_cap = HEAT_K * {48'd0, cap};
  wire [63:0] product_fin = HEAT_K * {48'd0, fin};
  wire [63:0] product_sum = HEAT_K * ({48'd0, cap} + {48'd0, fin});
  wire [63:0] room_scaled = {32'd0, room} << SHIFT;

  always @(*) begin
    `ROUND_CHECK(STEP_MUL, product_cap == partial_cap[24])
    `ROUND_CHECK(STEP_MUL, product_fin == partial_fin[24])
    `ROUND_CHECK(STEP_MUL, product_sum == partial_sum[24])
    `ROUND_CHECK(STEP_SPLIT, product_sum == product_cap + product_fin)
    `ROUND_CHECK(STEP_FLOOR, product_cap < 64'h100_0000_0000 && product_fin < 64'h100_0000_0000)
    `ROUND_CHECK(STEP_FLOOR, (product_cap >> SHIFT) + (product_fin >> SHIFT) <= (product_sum >> SHIFT))
    if (product_sum <= room_scaled) `ROUND_CHECK(STEP_SCALE, (product_sum >> SHIFT) <= {32'd0, room})
    `ROUND_CHECK(STEP_ROUND, rounds(cap, fin, room))
    `ROUND_CHECK(STEP_MONO, monotone(cap, fin))
  end

endmodule
