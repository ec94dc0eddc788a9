// ============================================================================
// mbt_reg_mul.v : shift-add multiplier for validation
// ============================================================================

module mbt_reg_mul #(
    parameter OPERAND_W = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   mbt_reg_mul_load,
    input  wire                   mbt_reg_mul_step,
    input  wire [  OPERAND_W-1:0] mbt_reg_mul_multiplicand,
    input  wire [  OPERAND_W-1:0] mbt_reg_mul_multiplier,
    output wire [2*OPERAND_W-1:0] mbt_reg_mul_product
);

  reg  [OPERAND_W-1:0] mbt_reg_mul_hi;
  reg  [OPERAND_W-1:0] mbt_reg_mul_lo;
  reg  [OPERAND_W-1:0] mbt_reg_mul_mcand;

  // one add-and-shift step, multiplier bits leave at the bottom of lo
  wire [  OPERAND_W:0] mbt_reg_mul_sum;

  assign mbt_reg_mul_sum = {1'b0, mbt_reg_mul_hi} +
      {1'b0, (mbt_reg_mul_lo[0] ? mbt_reg_mul_mcand : {OPERAND_W{1'b0}})};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_mul_hi    <= {OPERAND_W{1'b0}};
      mbt_reg_mul_lo    <= {OPERAND_W{1'b0}};
      mbt_reg_mul_mcand <= {OPERAND_W{1'b0}};
    end else if (mbt_reg_mul_load) begin
      mbt_reg_mul_hi    <= {OPERAND_W{1'b0}};
      mbt_reg_mul_lo    <= mbt_reg_mul_multiplier;
      mbt_reg_mul_mcand <= mbt_reg_mul_multiplicand;
    end else if (mbt_reg_mul_step) begin
      mbt_reg_mul_hi <= mbt_reg_mul_sum[OPERAND_W:1];
      mbt_reg_mul_lo <= {mbt_reg_mul_sum[0], mbt_reg_mul_lo[OPERAND_W-1:1]};
    end
  end

  assign mbt_reg_mul_product = {mbt_reg_mul_hi, mbt_reg_mul_lo};

endmodule
