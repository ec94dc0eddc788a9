// ============================================================================
// mbt_lim_decay.v : anode heat decay h - (h * k_cool >> 32)
// ============================================================================

module mbt_lim_decay (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] heat_in,
    input  wire [31:0] kcool,
    output reg  [31:0] heat_out
);

  // Partial products
  reg [31:0] prod_hh_s1;
  reg [31:0] prod_hl_s1;
  reg [31:0] prod_lh_s1;
  reg [31:0] prod_ll_s1;
  reg [31:0] heat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_hh_s1 <= 32'd0;
      prod_hl_s1 <= 32'd0;
      prod_lh_s1 <= 32'd0;
      prod_ll_s1 <= 32'd0;
      heat_s1    <= 32'd0;
    end else begin
      prod_hh_s1 <= heat_in[31:16] * kcool[31:16];
      prod_hl_s1 <= heat_in[31:16] * kcool[15:0];
      prod_lh_s1 <= heat_in[15:0] * kcool[31:16];
      prod_ll_s1 <= heat_in[15:0] * kcool[15:0];
      heat_s1    <= heat_in;
    end
  end

  // Carry of the low half into bit 32, the low 32 bits are dropped
  wire [32:0] mid_sum = {1'b0, prod_hl_s1} + {1'b0, prod_lh_s1};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [48:0] low_sum = {mid_sum, 16'd0} + {17'd0, prod_ll_s1};
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [31:0] prod_hh_s2;
  reg  [16:0] carry_s2;
  reg  [31:0] heat_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_hh_s2 <= 32'd0;
      carry_s2   <= 17'd0;
      heat_s2    <= 32'd0;
    end else begin
      prod_hh_s2 <= prod_hh_s1;
      carry_s2   <= low_sum[48:32];
      heat_s2    <= heat_s1;
    end
  end

  // Cooling never exceeds the heat because k_cool is below one
  wire [31:0] cooling = prod_hh_s2 + {15'd0, carry_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      heat_out <= 32'd0;
    end else begin
      heat_out <= heat_s2 - cooling;
    end
  end

endmodule
