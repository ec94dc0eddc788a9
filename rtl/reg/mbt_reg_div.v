// ============================================================================
// mbt_reg_div.v : shift-subtract divider for validation
// ============================================================================

module mbt_reg_div #(
    parameter DIVIDEND_W = 48,
    parameter DIVISOR_W  = 32
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  mbt_reg_div_load,
    input  wire                  mbt_reg_div_step,
    input  wire [DIVIDEND_W-1:0] mbt_reg_div_dividend,
    input  wire [ DIVISOR_W-1:0] mbt_reg_div_divisor,
    output wire [DIVIDEND_W-1:0] mbt_reg_div_quotient
);

  reg  [DIVIDEND_W-1:0] mbt_reg_div_quo;
  reg  [ DIVISOR_W-1:0] mbt_reg_div_rem;
  reg  [ DIVISOR_W-1:0] mbt_reg_div_dvs;

  // one restoring step
  wire [   DIVISOR_W:0] mbt_reg_div_shifted;
  wire [ DIVISOR_W+1:0] mbt_reg_div_trial;
  wire                  mbt_reg_div_fits;

  assign mbt_reg_div_shifted = {mbt_reg_div_rem, mbt_reg_div_quo[DIVIDEND_W-1]};
  assign mbt_reg_div_trial   = {1'b0, mbt_reg_div_shifted} - {2'b00, mbt_reg_div_dvs};
  assign mbt_reg_div_fits    = !mbt_reg_div_trial[DIVISOR_W+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_div_quo <= {DIVIDEND_W{1'b0}};
      mbt_reg_div_rem <= {DIVISOR_W{1'b0}};
      mbt_reg_div_dvs <= {DIVISOR_W{1'b0}};
    end else if (mbt_reg_div_load) begin
      mbt_reg_div_quo <= mbt_reg_div_dividend;
      mbt_reg_div_rem <= {DIVISOR_W{1'b0}};
      mbt_reg_div_dvs <= mbt_reg_div_divisor;
    end else if (mbt_reg_div_step) begin
      mbt_reg_div_quo <= {mbt_reg_div_quo[DIVIDEND_W-2:0], mbt_reg_div_fits};
      mbt_reg_div_rem <= mbt_reg_div_fits ? mbt_reg_div_trial[DIVISOR_W-1:0] : mbt_reg_div_shifted[DIVISOR_W-1:0];
    end
  end

  assign mbt_reg_div_quotient = mbt_reg_div_quo;

endmodule
