// ============================================================================
// mbt_chk_decay.v : checker heat decay, own partial-product order
// ============================================================================

module mbt_chk_decay (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] heat_in,
    input  wire [31:0] kcool,
    output reg  [31:0] heat_out
);

  // Only the upper halves of the low product and column reach bit 32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] low_product = kcool[15:0] * heat_in[15:0];
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [31:0] part_top_s1;
  reg  [31:0] part_cross_a_s1;
  reg  [31:0] part_cross_b_s1;
  reg  [15:0] part_low_s1;
  reg  [31:0] heat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_top_s1     <= 32'd0;
      part_cross_a_s1 <= 32'd0;
      part_cross_b_s1 <= 32'd0;
      part_low_s1     <= 16'd0;
      heat_s1         <= 32'd0;
    end else begin
      part_top_s1     <= kcool[31:16] * heat_in[31:16];
      part_cross_a_s1 <= kcool[15:0] * heat_in[31:16];
      part_cross_b_s1 <= kcool[31:16] * heat_in[15:0];
      part_low_s1     <= low_product[31:16];
      heat_s1         <= heat_in;
    end
  end

  // Upper halves of the cross terms, and the carry of their lower halves
  /* verilator lint_off UNUSEDSIGNAL */
  wire [17:0] low_column = {2'd0, part_cross_a_s1[15:0]} + {2'd0, part_cross_b_s1[15:0]} +
      {2'd0, part_low_s1};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [31:0] upper_s2;
  reg [1:0] carry_s2;
  reg [31:0] heat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_s2 <= 32'd0;
      carry_s2 <= 2'd0;
      heat_s2  <= 32'd0;
    end else begin
      upper_s2 <= part_top_s1 + {16'd0, part_cross_a_s1[31:16]} + {16'd0, part_cross_b_s1[31:16]};
      carry_s2 <= low_column[17:16];
      heat_s2  <= heat_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heat_out <= 32'd0;
    end else begin
      heat_out <= heat_s2 - upper_s2 - {30'd0, carry_s2};
    end
  end

endmodule
