// ============================================================================
// fakeram7_2048x39.v : simulation model of the ASAP7 RAM macro
// ============================================================================
// The PDK's own model does not compile in Icarus and merges written data
// into the old word, so the gate-level check uses this one. Read data is
// unknown after a cycle without ce_in, as in the PDK's model.

`timescale 1ns / 1ps

module fakeram7_2048x39 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  output reg [38:0] rd_out;
  input wire [10:0] addr_in;
  input wire we_in;
  input wire [38:0] wd_in;
  input wire clk;
  input wire ce_in;

  reg [38:0] mem[0:2047];
  integer word;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && ^{we_in, addr_in} !== 1'bx) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end else begin
      rd_out <= {39{1'bx}};

      // Unknown enable, write or address corrupts every word
      if (ce_in !== 1'b0 && we_in !== 1'b0) begin
        for (word = 0; word < 2048; word = word + 1) begin
          mem[word] <= {39{1'bx}};
        end
      end
    end
  end

endmodule
