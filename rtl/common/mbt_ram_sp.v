// ============================================================================
// mbt_ram_sp.v : single-port RAM wrapper
// ============================================================================

module mbt_ram_sp #(
    parameter DEPTH  = 4096,
    parameter WIDTH  = 32,
    parameter ADDR_W = 12
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Read data is registered and valid only in the cycle after en with we
  // low. Contents are never reset.

`ifdef MBT_ASAP7_MACROS
  localparam MACRO_DEPTH = 2048;
  localparam MACRO_WIDTH = 39;
  localparam MACRO_AW = 11;
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam MACRO_DEPTH = 2048;
  localparam MACRO_WIDTH = 39;
  localparam MACRO_AW = 11;
  localparam USE_MACRO = 0;
`endif

  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  generate
    if (USE_MACRO) begin : g_macro
      // ======================================================================
      // Tiled macros
      // ======================================================================
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [ROW_W-1:0] row_sel;
      wire [MACRO_AW-1:0] macro_addr;
      reg [ROW_W-1:0] row_sel_q;
      wire [ROWS*COLS*MACRO_WIDTH-1:0] tile_rdata;
      wire [COLS*MACRO_WIDTH-1:0] wdata_wide;
      reg [COLS*MACRO_WIDTH-1:0] rdata_wide;
      integer r;

      if (ROWS > 1) begin : g_rows
        assign row_sel = addr[ADDR_W-1:MACRO_AW];
      end else begin : g_one_row
        assign row_sel = 1'b0;
      end

      // A RAM shallower than one macro leaves the upper address bits at zero
      if (ADDR_W < MACRO_AW) begin : g_addr_pad
        assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_full
        assign macro_addr = addr[MACRO_AW-1:0];
      end

      assign wdata_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

      always @(posedge clk) begin
        if (en) begin
          row_sel_q <= row_sel;
        end
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (en && (row_sel == row)),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[(row*COLS+col)*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      always @(*) begin
        rdata_wide = {(COLS * MACRO_WIDTH) {1'b0}};
        for (r = 0; r < ROWS; r = r + 1) begin
          if (row_sel_q == r) begin
            rdata_wide = tile_rdata[r*COLS*MACRO_WIDTH+:COLS*MACRO_WIDTH];
          end
        end
      end

      assign rdata = rdata_wide[WIDTH-1:0];

    end else begin : g_model
      // ======================================================================
      // Behavioral model, also the flop array for small RAMs
      // ======================================================================
      // An array of macro size behaves as the macro does, so that no caller
      // can come to rely on read data held past its cycle. The macro returns
      // the old word on a write and unknown data after a cycle without en.
      localparam MACRO_SIZE = (DEPTH * WIDTH > 4096);

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end
          if (!we || MACRO_SIZE) begin
            rdata_q <= mem[addr];
          end
        end else if (MACRO_SIZE) begin
          rdata_q <= {WIDTH{1'bx}};
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
