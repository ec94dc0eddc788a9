// ============================================================================
// mbt_reg_mul.v : shift-add multiplier for validation
// ============================================================================

module mbt_reg_mul #(
    parameter OPERAND_W = 32
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   load,
    input  wire                   step,
    input  wire [  OPERAND_W-1:0] multiplicand,
    input  wire [  OPERAND_W-1:0] multiplier,
    output wire [2*OPERAND_W-1:0] product
);

  reg  [OPERAND_W-1:0] mbt_reg_mul_hi;
  reg  [OPERAND_W-1:0] mbt_reg_mul_lo;
  reg  [OPERAND_W-1:0] mbt_reg_mul_mcand;

  // one add-and-shift step, multiplier bits leave at the bottom of lo
  wire [  OPERAND_W:0] sum;

  assign sum = {1'b0, mbt_reg_mul_hi} +
      {1'b0, (mbt_reg_mul_lo[0] ? mbt_reg_mul_mcand : {OPERAND_W{1'b0}})};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_mul_hi    <= {OPERAND_W{1'b0}};
      mbt_reg_mul_lo    <= {OPERAND_W{1'b0}};
      mbt_reg_mul_mcand <= {OPERAND_W{1'b0}};
    end else if (load) begin
      mbt_reg_mul_hi    <= {OPERAND_W{1'b0}};
      mbt_reg_mul_lo    <= multiplier;
      mbt_reg_mul_mcand <= multiplicand;
    end else if (step) begin
      mbt_reg_mul_hi <= sum[OPERAND_W:1];
      mbt_reg_mul_lo <= {sum[0], mbt_reg_mul_lo[OPERAND_W-1:1]};
    end
  end

  assign product = {mbt_reg_mul_hi, mbt_reg_mul_lo};

endmodule
