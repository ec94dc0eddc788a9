// ============================================================================
// spacing_cover.sv : cover of two pulses a given spacing apart
// ============================================================================

module spacing_cover #(
    parameter GAP = 16
) (
    clk,
    rst_n,
    pulse
);

  input wire clk;
  input wire rst_n;
  input wire pulse;

  // cycles since the last pulse, held at 127
  reg       seen;
  reg [6:0] since;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen  <= 1'b0;
      since <= 7'd0;
    end else if (pulse) begin
      seen  <= 1'b1;
      since <= 7'd1;
    end else if (since != 7'd127) begin
      since <= since + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (pulse && seen && since == GAP);
    end
  end

endmodule
