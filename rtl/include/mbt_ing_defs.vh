// ============================================================================
// mbt_ing_defs.vh : ingest formats, states and latencies
// ============================================================================

// Included inside mbt_ing modules after mbt_defs.vh. Only localparams.

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off

// ----------------------------------------------------------------------------
// Latency
// ----------------------------------------------------------------------------
localparam MBT_ING_TOK_LAT     = 6;  // token slot to I0 or CLOSE on the stream
localparam MBT_ING_SMP_WAIT    = 5;  // next token slot to SAMPLE on the stream
localparam MBT_ING_REC_LAT     = 1;  // TLAST or timeout to record and event

// ----------------------------------------------------------------------------
// Packet
// ----------------------------------------------------------------------------
localparam MBT_ING_LEN_W       = 16;  // beat count, saturating
localparam MBT_ING_LEN_MAX     = 16'hFFFF;
localparam MBT_ING_POS_W       = 2;   // header position
localparam MBT_ING_CH_W        = 10;
localparam MBT_ING_RG_W        = 3;

// packet phase, by beat position
localparam MBT_ING_PH_W        = 2;
localparam MBT_ING_PH_HDR      = 2'd0;
localparam MBT_ING_PH_SMP      = 2'd1;
localparam MBT_ING_PH_TRL      = 2'd2;
localparam MBT_ING_PH_EXCESS   = 2'd3;

// packet class
localparam MBT_ING_CLS_W       = 2;
localparam MBT_ING_CLS_NONE    = 2'd0;  // between packets
localparam MBT_ING_CLS_CAND    = 2'd1;  // started while enabled
localparam MBT_ING_CLS_SKIP    = 2'd2;  // started while disabled
localparam MBT_ING_CLS_CUT     = 2'd3;  // candidate ended by a view timeout

// internal token kind, beside MBT_KIND_I0, SAMPLE and CLOSE
localparam MBT_ING_KIND_END    = 2'd3;  // runt end, never sent

// ----------------------------------------------------------------------------
// Correction
// ----------------------------------------------------------------------------
localparam MBT_ING_DIFF_W      = 25;  // raw minus offset, signed
localparam MBT_ING_HALF_W      = 12;  // difference split for the multiply
localparam MBT_ING_PART_W      = 28;  // 12 x 16 partial product
localparam MBT_ING_PROD_W      = 40;  // 24 x 16 product
localparam MBT_ING_GAIN_FRAC   = 14;
localparam MBT_ING_ROUND       = 40'd8192;  // half of the gain LSB
localparam MBT_ING_SAMPLE_MAX  = 24'hFFFFFF;
// verilog_format: on
