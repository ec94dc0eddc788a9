// ============================================================================
// heat_proof.svh : proof sizes, coefficients and heat arithmetic
// ============================================================================

// Included in the module body of lim_caps_formal.sv, chk_formal.sv and
// heat_round_formal.sv, after the localparam include files. heat_limit is a
// port of all three.

`ifdef HEAT_PROOF
`ifndef FIXED_COEFFICIENTS
`ifndef FREE_COEFFICIENTS
`define HEAT_COEFFICIENTS
`endif
`endif
`endif

// The heat task is split by group of invariants, in the order below. Each
// run proves its own group and assumes the groups before it, which the
// earlier runs prove, so the runs together prove every group. No group
// rests on a later one in the same cycle. The other tasks prove every group
// at once.
localparam HEAT_COUNT = 0;  // event counters
localparam HEAT_PIPE = 1;  // product and decay pipelines
localparam HEAT_STATE = 2;  // H, Psnap and fsnap against the model
localparam HEAT_LEMMA = 3;  // decay(H) against Psnap and fsnap
localparam HEAT_BOUND = 4;  // heat cap from the bound
localparam HEAT_TEST = 7;  // exact heat test, its verdict and H within the limit

// At K = 300 the heat cap takes two more groups after HEAT_BOUND, its
// rounded heat and its heat test. At K = 320 both belong to HEAT_BOUND.
`ifdef HEAT_COEFFICIENTS
localparam HEAT_ROUND = HEAT_BOUND;
localparam HEAT_CAP = HEAT_BOUND;
`else
localparam HEAT_ROUND = 5;
localparam HEAT_CAP = 6;
`endif

`ifdef HEAT_PROOF
`define HEAT_CHECK(group, expr) \
  begin if ((group) == `HEAT_GROUP) assert (expr); else if ((group) < `HEAT_GROUP) assume (expr); end
`else
`define HEAT_CHECK(group, expr) assert (expr);
`endif

// ============================================================================
// Proof sizes and heat coefficients
// ============================================================================
localparam NVIEWS = 16;
localparam SLOTS = NVIEWS - 1;
localparam RING_DEPTH = 16;
localparam RING_AW = 4;
localparam AGE_MAX = 31;
localparam SINCE_MAX = 15;

// The bound contract of heat_bound_free.sv is proved for these values.
// The heat tasks run at K = 320 unless FIXED_COEFFICIENTS selects the
// coefficients of the cap proofs. FREE_COEFFICIENTS leaves them undriven,
// and the script makes them constants of any value.

`ifdef FREE_COEFFICIENTS
wire [ 7:0] KV;
wire [15:0] KHEAT;
wire [ 5:0] SHIFT;
wire [47:0] RECIP;
wire [23:0] heat_k_free = {8'd0, KV} * KHEAT;
wire [63:0] HEAT_K = {40'd0, heat_k_free};
`elsif HEAT_COEFFICIENTS
localparam [7:0] KV = 8'd80;
localparam [15:0] KHEAT = 16'd4;
localparam [5:0] SHIFT = 6'd8;
localparam [47:0] RECIP = 48'd3435973836;  // floor(2^40 / 320)
localparam [63:0] HEAT_K = 64'd320;
`else
localparam [7:0] KV = 8'd100;
localparam [15:0] KHEAT = 16'd3;
localparam [5:0] SHIFT = 6'd4;
localparam [47:0] RECIP = 48'd3665038759;  // floor(2^40 / 300)
localparam [63:0] HEAT_K = 64'd300;
`endif
`ifdef FREE_KCOOL
wire [31:0] KCOOL;
`else
localparam [31:0] KCOOL = 32'h0400_0000;
`endif

wire [MBT_NVIEWS_W-1:0] nviews = NVIEWS;

// ============================================================================
// Heat arithmetic of the specification
// ============================================================================
function automatic [31:0] decay(input [31:0] heat);
  reg [63:0] cooling;
  begin
    cooling = ({32'd0, heat} * {32'd0, KCOOL}) >> 32;
    decay   = heat - cooling[31:0];
  end
endfunction

`include "heat_terms.svh"
`ifdef FREE_COEFFICIENTS
`include "heat_limbs.svh"
`endif

// heat cap that a bound leaves after the previous final setpoint
function automatic [15:0] cap_of(input [16:0] bound, input [15:0] previous);
  reg [16:0] rest;
  begin
    rest   = (bound > {1'b0, previous}) ? bound - {1'b0, previous} : 17'd0;
    cap_of = rest[16] ? 16'hFFFF : rest[15:0];
  end
endfunction

// what the register unit validates
wire [63:0] cool_at_limit = {32'd0, heat_limit} - {32'd0, decay(heat_limit)};
