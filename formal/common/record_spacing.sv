// ============================================================================
// record_spacing.sv : record spacing assumption and its invariants
// ============================================================================

module record_spacing #(
    parameter GAP        = 16,
    parameter DEPTH      = 1,
    parameter INVARIANTS = 1
) (
    clk,
    rst_n,
    in_valid,
    delay_valid
);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [DEPTH:1] delay_valid;

  // records GAP cycles apart or more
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

  always @(*) begin
    if (in_valid) assume (since_in >= GAP);
  end

  // Induction invariants over the delay line of the harness, in which
  // delay_valid[k] is the record that arrived k cycles ago
  generate
    if (INVARIANTS) begin : g_invariants
      integer k;
      integer m;
      integer newest;

      always @(*) begin
        newest = 0;
        for (k = DEPTH; k >= 1; k = k - 1) begin
          if (delay_valid[k]) newest = k;
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
          assert (since_in <= GAP);
          if (newest != 0) assert (since_in == ((newest < GAP) ? newest : GAP));
          for (k = 1; k <= DEPTH; k = k + 1) begin
            for (m = k + 1; m <= DEPTH; m = m + 1) begin
              if (delay_valid[k] && delay_valid[m]) assert (m - k >= GAP);
            end
          end
        end
      end
    end
  endgenerate

endmodule
