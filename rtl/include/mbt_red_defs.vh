// ============================================================================
// mbt_red_defs.vh : reduce unit formats and latencies
// ============================================================================

// Included inside mbt_red modules after mbt_defs.vh. Only localparams.

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off

// ----------------------------------------------------------------------------
// Latency
// ----------------------------------------------------------------------------
localparam MBT_RED_LAT         = 6;   // CLOSE beat to metric

// ----------------------------------------------------------------------------
// Boxcar and sums
// ----------------------------------------------------------------------------
localparam MBT_RED_WIN         = 9;   // boxcar length in channels
localparam MBT_RED_RUN_W       = 4;   // run length, 0 to 9
localparam MBT_RED_RG_W        = 3;
localparam MBT_RED_NGROUPS     = 8;
localparam MBT_RED_SUM9_W      = 20;  // nine line integrals
localparam MBT_RED_RGSUM_W     = 29;  // 8,192 line integrals

// ----------------------------------------------------------------------------
// Mean by reciprocal
// ----------------------------------------------------------------------------
localparam MBT_RED_ROUND       = 4;        // half of the boxcar length
localparam MBT_RED_RECIP       = 932068;   // ceil(2^23 / 9)
localparam MBT_RED_RECIP_W     = 20;
localparam MBT_RED_RECIP_SHIFT = 23;
localparam MBT_RED_HALF_W      = 10;       // partial-product operand width
localparam MBT_RED_PROD_W      = 40;
// verilog_format: on
