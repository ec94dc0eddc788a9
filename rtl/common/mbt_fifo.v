// ============================================================================
// mbt_fifo.v : small flop FIFO
// ============================================================================

module mbt_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire [  WIDTH-1:0] pop_data,
    output wire               empty,
    output wire               full,
    output wire [COUNT_W-1:0] count
);

  // A push into a full FIFO is dropped and a pop from an empty one does
  // nothing. Callers must not rely on either; the bound checker flags both.
  // Push and pop in one cycle on a full FIFO is allowed.

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] fill;

  wire do_pop = pop && (fill != {COUNT_W{1'b0}});
  wire do_push = push && ((fill != DEPTH[COUNT_W-1:0]) || do_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      fill   <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr <= (wr_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (do_pop) begin
        rd_ptr <= (rd_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      end
      if (do_push && !do_pop) begin
        fill <= fill + 1'b1;
      end else if (do_pop && !do_push) begin
        fill <= fill - 1'b1;
      end
    end
  end

  // Storage holds data only, so it is not reset.
  always @(posedge clk) begin
    if (do_push) begin
      mem[wr_ptr] <= push_data;
    end
  end

  assign pop_data = mem[rd_ptr];
  assign empty    = (fill == {COUNT_W{1'b0}});
  assign full     = (fill == DEPTH[COUNT_W-1:0]);
  assign count    = fill;

endmodule
