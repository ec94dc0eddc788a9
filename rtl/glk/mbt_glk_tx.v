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
    mbt_glk_tx_first_offer,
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
  input wire [MBT_GLK_WORD_W-1:0] mbt_glk_tx_word0;
  input wire [MBT_GLK_WORD_W-1:0] mbt_glk_tx_word1;
  input wire [MBT_GLK_WORD_W-1:0] mbt_glk_tx_word2;
  output wire mbt_glk_tx_free;
  output wire mbt_glk_tx_done;
  output wire mbt_glk_tx_first_offer;
  output reg mbt_cmd_tvalid;
  input wire mbt_cmd_tready;
  output reg [MBT_GLK_BYTE_W-1:0] mbt_cmd_tdata;
  output reg mbt_cmd_tlast;

  localparam CRC_STEPS = 3;
  localparam PHASE_W = 2;

  reg [MBT_GLK_PAYLOAD_W-1:0] mbt_glk_payload;
  reg [MBT_GLK_CRC_W-1:0] mbt_glk_crc;
  reg [PHASE_W-1:0] mbt_glk_crc_phase;
  reg [MBT_GLK_BYTE_IDX_W-1:0] mbt_glk_byte_idx;
  reg [MBT_GLK_CRC_W-1:0] mbt_glk_crc_data;
  wire [MBT_GLK_CRC_W-1:0] mbt_glk_crc_next;
  wire mbt_glk_transfer;
  wire [MBT_GLK_BYTE_IDX_W-1:0] mbt_glk_byte_next;
  wire [MBT_GLK_FRAME_W-1:0] mbt_glk_frame;

  assign mbt_glk_transfer = mbt_cmd_tvalid && mbt_cmd_tready;
  assign mbt_glk_tx_done = mbt_glk_transfer && mbt_cmd_tlast;
  assign mbt_glk_tx_first_offer = mbt_cmd_tvalid && (mbt_glk_byte_idx == {MBT_GLK_BYTE_IDX_W{1'b0}});
  assign mbt_glk_tx_free = !mbt_cmd_tvalid || mbt_glk_tx_done;
  assign mbt_glk_byte_next = mbt_glk_byte_idx + 1'b1;
  assign mbt_glk_frame = {~mbt_glk_crc, mbt_glk_payload};

  // --------------------------------------------------------------------------
  // CRC, one payload word per cycle after the load
  // --------------------------------------------------------------------------
  always @(*) begin
    case (mbt_glk_crc_phase)
      2'd0:    mbt_glk_crc_data = mbt_glk_payload[0*MBT_GLK_WORD_W+:MBT_GLK_WORD_W];
      2'd1:    mbt_glk_crc_data = mbt_glk_payload[1*MBT_GLK_WORD_W+:MBT_GLK_WORD_W];
      default: mbt_glk_crc_data = mbt_glk_payload[2*MBT_GLK_WORD_W+:MBT_GLK_WORD_W];
    endcase
  end

  mbt_crc32_step u_crc_step (
      .crc_in (mbt_glk_crc),
      .data   (mbt_glk_crc_data),
      .crc_out(mbt_glk_crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_glk_crc       <= MBT_GLK_CRC_INIT;
      mbt_glk_crc_phase <= CRC_STEPS[PHASE_W-1:0];
    end else if (mbt_glk_tx_load) begin
      mbt_glk_crc       <= MBT_GLK_CRC_INIT;
      mbt_glk_crc_phase <= {PHASE_W{1'b0}};
    end else if (mbt_glk_crc_phase != CRC_STEPS[PHASE_W-1:0]) begin
      mbt_glk_crc       <= mbt_glk_crc_next;
      mbt_glk_crc_phase <= mbt_glk_crc_phase + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Byte stream
  // --------------------------------------------------------------------------
  // The CRC bytes are read no earlier than the 12th transfer after the load,
  // by which time the three steps have long finished.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_cmd_tvalid   <= 1'b0;
      mbt_cmd_tdata <= {MBT_GLK_BYTE_W{1'b0}};
      mbt_cmd_tlast    <= 1'b0;
      mbt_glk_byte_idx <= {MBT_GLK_BYTE_IDX_W{1'b0}};
      mbt_glk_payload  <= {MBT_GLK_PAYLOAD_W{1'b0}};
    end else if (mbt_glk_tx_load) begin
      mbt_cmd_tvalid   <= 1'b1;
      mbt_cmd_tdata    <= mbt_glk_tx_word0[MBT_GLK_BYTE_W-1:0];
      mbt_cmd_tlast    <= 1'b0;
      mbt_glk_byte_idx <= {MBT_GLK_BYTE_IDX_W{1'b0}};
      mbt_glk_payload  <= {mbt_glk_tx_word2, mbt_glk_tx_word1, mbt_glk_tx_word0};
    end else if (mbt_glk_transfer) begin
      if (mbt_cmd_tlast) begin
        mbt_cmd_tvalid <= 1'b0;
        mbt_cmd_tlast  <= 1'b0;
      end else begin
        mbt_cmd_tdata    <= mbt_glk_frame[mbt_glk_byte_next*MBT_GLK_BYTE_W+:MBT_GLK_BYTE_W];
        mbt_cmd_tlast    <= (mbt_glk_byte_next == MBT_GLK_BYTES[MBT_GLK_BYTE_IDX_W-1:0] - 1'b1);
        mbt_glk_byte_idx <= mbt_glk_byte_next;
      end
    end
  end

endmodule
