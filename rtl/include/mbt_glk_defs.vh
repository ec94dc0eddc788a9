// ============================================================================
// mbt_glk_defs.vh : command link sizes, states and latencies
// ============================================================================
// Included inside the module body, after mbt_defs.vh. Only localparams.

// ----------------------------------------------------------------------------
// Record queue
// ----------------------------------------------------------------------------
localparam MBT_GLK_QDEPTH = 4;
localparam MBT_GLK_QPTR_W = 2;
localparam MBT_GLK_QCOUNT_W = 3;

// ----------------------------------------------------------------------------
// Ack table
// ----------------------------------------------------------------------------
localparam MBT_GLK_SLOTS = 16;
localparam MBT_GLK_SLOT_W = 4;
localparam MBT_GLK_TIMER_W = 16;
localparam MBT_GLK_ST_W = 3;
localparam MBT_GLK_ST_FREE = 3'd0;  // empty or acknowledged
localparam MBT_GLK_ST_WAIT1 = 3'd1;  // sent once, first deadline
localparam MBT_GLK_ST_PEND = 3'd2;  // resend pending
localparam MBT_GLK_ST_WAIT2 = 3'd3;  // resent, second deadline
localparam MBT_GLK_ST_ACKRS = 3'd4;  // acked after the resend started
localparam MBT_GLK_ST_GONE = 3'd5;  // given up

// ----------------------------------------------------------------------------
// Frame
// ----------------------------------------------------------------------------
localparam MBT_GLK_BYTES = 16;
localparam MBT_GLK_BYTE_W = 8;
localparam MBT_GLK_WORD_W = 32;  // payload word, one CRC step
localparam MBT_GLK_PAYLOAD_W = 96;  // three words
localparam MBT_GLK_CRC_W = 32;
localparam MBT_GLK_FRAME_W = 128;  // payload and CRC
localparam MBT_GLK_BYTE_IDX_W = 4;
localparam MBT_GLK_CRC_INIT = 32'hFFFF_FFFF;

// ----------------------------------------------------------------------------
// Readback history and monitor
// ----------------------------------------------------------------------------
localparam MBT_GLK_HIST_DEPTH = 1024;
localparam MBT_GLK_HIST_AW = 10;
localparam MBT_GLK_RX_W = 10;  // records since load, saturating
localparam MBT_GLK_RX_SAT = 10'd512;
localparam MBT_GLK_RB_WAIT = 4;  // reads waiting for the history port
localparam MBT_GLK_RB_WAIT_W = 3;
localparam MBT_GLK_RB_CNT_W = 8;

// ----------------------------------------------------------------------------
// Latency, record arrival to first byte offered
// ----------------------------------------------------------------------------
localparam MBT_GLK_LAT = 2;  // queue empty, link idle
localparam MBT_GLK_LAT_BUSY = 17;  // a frame on the link, ready held high
localparam MBT_GLK_II = 16;  // cycles per frame
localparam MBT_GLK_RB_LAT = 4;  // readback beat to cause, history free
