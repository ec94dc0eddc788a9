// ============================================================================
// mbt_glk_tx.v : command frame serializer with CRC
// ============================================================================

module mbt_glk_tx (
    clk,
    rst_n,
    mbt_glk_tx_load,
    mbt_glk_tx_word0,
    mbt_glk_tx_word1,
    mbt_glk_tx_word2,
    mbt_glk_tx_free,
    mbt_glk_tx_done,
    mbt_glk_tx_first,
    mbt_cmd_tvalid,
    mbt_cmd_tready,
    mbt_cmd_tdata,
    mbt_cmd_tlast
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_glk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire mbt_glk_tx_load;
  input wire [31:0] mbt_glk_tx_word0;
  input wire [31:0] mbt_glk_tx_word1;
  input wire [31:0] mbt_glk_tx_word2;
  output wire mbt_glk_tx_free;
  output wire mbt_glk_tx_done;
  output wire mbt_glk_tx_first;
  output reg mbt_cmd_tvalid;
  input wire mbt_cmd_tready;
  output reg [7:0] mbt_cmd_tdata;
  output reg mbt_cmd_tlast;

  localparam CRC_STEPS = 3;

  reg  [                  95:0] payload;
  reg  [                  31:0] crc;
  reg  [                   1:0] crc_phase;
  reg  [MBT_GLK_BYTE_IDX_W-1:0] byte_idx;
  reg  [                  31:0] crc_data;
  wire [                  31:0] crc_next;
  wire                          transfer;
  wire [MBT_GLK_BYTE_IDX_W-1:0] byte_next;
  wire [                 127:0] frame;

  assign transfer         = mbt_cmd_tvalid && mbt_cmd_tready;
  assign mbt_glk_tx_done  = transfer && mbt_cmd_tlast;
  assign mbt_glk_tx_first = transfer && (byte_idx == {MBT_GLK_BYTE_IDX_W{1'b0}});
  assign mbt_glk_tx_free  = !mbt_cmd_tvalid || mbt_glk_tx_done;
  assign byte_next        = byte_idx + 1'b1;
  assign frame            = {~crc, payload};

  // --------------------------------------------------------------------------
  // CRC, one payload word per cycle after the load
  // --------------------------------------------------------------------------
  always @(*) begin
    case (crc_phase)
      2'd0:    crc_data = payload[31:0];
      2'd1:    crc_data = payload[63:32];
      default: crc_data = payload[95:64];
    endcase
  end

  mbt_crc32_step u_crc_step (
      .crc_in (crc),
      .data   (crc_data),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc       <= MBT_GLK_CRC_INIT;
      crc_phase <= CRC_STEPS[1:0];
    end else if (mbt_glk_tx_load) begin
      crc       <= MBT_GLK_CRC_INIT;
      crc_phase <= 2'd0;
    end else if (crc_phase != CRC_STEPS[1:0]) begin
      crc       <= crc_next;
      crc_phase <= crc_phase + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Byte stream
  // --------------------------------------------------------------------------
  // The CRC bytes are read no earlier than the 12th transfer after the load,
  // by which time the three steps have long finished.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_cmd_tvalid <= 1'b0;
      mbt_cmd_tdata  <= 8'h00;
      mbt_cmd_tlast  <= 1'b0;
      byte_idx       <= {MBT_GLK_BYTE_IDX_W{1'b0}};
      payload        <= 96'h0;
    end else if (mbt_glk_tx_load) begin
      mbt_cmd_tvalid <= 1'b1;
      mbt_cmd_tdata  <= mbt_glk_tx_word0[7:0];
      mbt_cmd_tlast  <= 1'b0;
      byte_idx       <= {MBT_GLK_BYTE_IDX_W{1'b0}};
      payload        <= {mbt_glk_tx_word2, mbt_glk_tx_word1, mbt_glk_tx_word0};
    end else if (transfer) begin
      if (mbt_cmd_tlast) begin
        mbt_cmd_tvalid <= 1'b0;
        mbt_cmd_tlast  <= 1'b0;
      end else begin
        mbt_cmd_tdata <= frame[{byte_next, 3'b000}+:8];
        mbt_cmd_tlast <= (byte_next == MBT_GLK_BYTES[MBT_GLK_BYTE_IDX_W-1:0] - 1'b1);
        byte_idx      <= byte_next;
      end
    end
  end

endmodule
