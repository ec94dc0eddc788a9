// ============================================================================
// fixed_latency.sv : fixed-latency valid pipeline of a unit contract
// ============================================================================

module fixed_latency #(
    parameter LAT = 1,
    parameter GAP = 1
) (
    clk,
    rst_n,
    in_valid,
    in_kind,
    in_seq,
    out_valid,
    out_kind,
    out_seq
);

  `include "mbt_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [MBT_KIND_W-1:0] in_kind;
  input wire [MBT_SEQ_W-1:0] in_seq;
  output wire out_valid;
  output wire [MBT_KIND_W-1:0] out_kind;
  output wire [MBT_SEQ_W-1:0] out_seq;

  // ==========================================================================
  // Delay
  // ==========================================================================
  reg     [       LAT:1] valid;
  reg     [MBT_KIND_W-1:0] kind  [1:LAT];
  reg     [ MBT_SEQ_W-1:0] seq   [1:LAT];
  integer                  i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= {LAT{1'b0}};
    end else begin
      valid[1] <= in_valid;
      for (i = 2; i <= LAT; i = i + 1) valid[i] <= valid[i-1];
    end
  end

  always @(posedge clk) begin
    kind[1] <= in_kind;
    seq[1]  <= in_seq;
    for (i = 2; i <= LAT; i = i + 1) begin
      kind[i] <= kind[i-1];
      seq[i]  <= seq[i-1];
    end
  end

  assign out_valid = valid[LAT];
  assign out_kind  = kind[LAT];
  assign out_seq   = seq[LAT];

  // ==========================================================================
  // Input spacing
  // ==========================================================================
  // The unit proof assumes inputs GAP cycles apart or more, so here it is a
  // proof obligation on the stage before
  generate
    if (GAP > 1) begin : g_spacing
      reg [5:0] since_in;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          since_in <= GAP[5:0];
        end else if (in_valid) begin
          since_in <= 6'd1;
        end else if (since_in < GAP) begin
          since_in <= since_in + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst_n && in_valid) assert (since_in >= GAP);
      end
    end
  endgenerate

endmodule
