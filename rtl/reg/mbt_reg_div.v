// ============================================================================
// mbt_reg_div.v : shift-subtract divider for validation
// ============================================================================

module mbt_reg_div #(
    parameter DIVIDEND_W = 48,
    parameter DIVISOR_W  = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  load,
    input  wire                  step,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [ DIVISOR_W-1:0] divisor,
    output wire [DIVIDEND_W-1:0] quotient
);

  reg  [DIVIDEND_W-1:0] mbt_reg_div_quo;
  reg  [ DIVISOR_W-1:0] mbt_reg_div_rem;
  reg  [ DIVISOR_W-1:0] mbt_reg_div_dvs;

  // one restoring step
  wire [   DIVISOR_W:0] shifted;
  wire [ DIVISOR_W+1:0] trial;
  wire                  fits;

  assign shifted = {mbt_reg_div_rem, mbt_reg_div_quo[DIVIDEND_W-1]};
  assign trial   = {1'b0, shifted} - {2'b00, mbt_reg_div_dvs};
  assign fits    = !trial[DIVISOR_W+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_div_quo <= {DIVIDEND_W{1'b0}};
      mbt_reg_div_rem <= {DIVISOR_W{1'b0}};
      mbt_reg_div_dvs <= {DIVISOR_W{1'b0}};
    end else if (load) begin
      mbt_reg_div_quo <= dividend;
      mbt_reg_div_rem <= {DIVISOR_W{1'b0}};
      mbt_reg_div_dvs <= divisor;
    end else if (step) begin
      mbt_reg_div_quo <= {mbt_reg_div_quo[DIVIDEND_W-2:0], fits};
      mbt_reg_div_rem <= fits ? trial[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
    end
  end

  assign quotient = mbt_reg_div_quo;

endmodule
