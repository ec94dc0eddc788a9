// ============================================================================
// lim_bound_formal.sv : proof harness, heat bound never too high
// ============================================================================

module lim_bound_formal (
    input wire        clk,
    input wire [31:0] headroom,
    input wire [ 7:0] free_kv,
    input wire [15:0] free_kheat,
    input wire [ 5:0] free_shift,
    input wire [47:0] free_recip
);

  `include "mbt_defs.vh"
  `include "mbt_lim_defs.vh"
  `include "mbt_chk_defs.vh"

`ifdef HEAT_COEFFICIENTS
  // the coefficients of the heat proofs
  wire [ 7:0] kv = 8'd80;
  wire [15:0] kheat = 16'd4;
  wire [ 5:0] shift = 6'd8;
  wire [47:0] recip = 48'd3435973836;  // floor(2^40 / 320)
`elsif FIXED_COEFFICIENTS
  // the coefficients of the cap proofs
  wire [ 7:0] kv = 8'd100;
  wire [15:0] kheat = 16'd3;
  wire [ 5:0] shift = 6'd4;
  wire [47:0] recip = 48'd3665038759;  // floor(2^40 / 300)
`else
  // free coefficients held for the whole run, with the reciprocal as the
  // register unit prepares it
  wire [ 7:0] kv = free_kv;
  wire [15:0] kheat = free_kheat;
  wire [ 5:0] shift = free_shift;
  wire [47:0] recip = free_recip;
`endif

  wire [23:0] heat_k = kv * kheat;
  reg  [77:0] held;
  reg         started = 1'b0;

  always @(posedge clk) begin
    held    <= {kv, kheat, shift, recip};
    started <= 1'b1;
  end

  always @(*) begin
    if (started) assume ({kv, kheat, shift, recip} == held);
    assume (heat_k != 24'd0);
    assume ({32'd0, recip} * {56'd0, heat_k} <= (80'd1 << 40));
  end

  // the limiter or checker pipeline, bound valid four cycles after the headroom
  wire [MBT_LIM_BOUND_W-1:0] bound;

`ifdef CHECKER_BOUND
  mbt_chk_bound u_bound (
      .clk                   (clk),
      .rst_n                 (1'b1),
      .mbt_chk_headroom_s1   (headroom),
      .mbt_chk_act_recip     (recip),
      .mbt_reg_cfg_heat_shift(shift),
      .mbt_chk_bound_s5      (bound)
  );
`else
  mbt_lim_bound u_bound (
      .clk                   (clk),
      .rst_n                 (1'b1),
      .mbt_lim_headroom_s1   (headroom),
      .mbt_lim_act_recip     (recip),
      .mbt_reg_cfg_heat_shift(shift),
      .mbt_lim_bound_s5      (bound)
  );
`endif

  reg [31:0] headroom_d1;
  reg [31:0] headroom_d2;
  reg [31:0] headroom_d3;
  reg [31:0] headroom_d4;
  reg [ 2:0] filled = 3'd0;

  always @(posedge clk) begin
    headroom_d1 <= headroom;
    headroom_d2 <= headroom_d1;
    headroom_d3 <= headroom_d2;
    headroom_d4 <= headroom_d3;
    if (filled != 3'd4) filled <= filled + 3'd1;
  end

  // K x C <= headroom x 2^s, so every m + f <= C adds at most the headroom
  wire [127:0] lhs = {104'd0, heat_k} * {{(128 - MBT_LIM_BOUND_W) {1'b0}}, bound};
  wire [127:0] rhs = {96'd0, headroom_d4} << shift;

  always @(*) begin
    if (filled == 3'd4) assert (lhs <= rhs);
  end

endmodule
