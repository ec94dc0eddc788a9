// ============================================================================
// mbt_zrf_defs.vh : z reference unit constants
// ============================================================================

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off
localparam MBT_ZRF_LAT        = 17;  // input record to output record, ZREF_ON = 1
localparam MBT_ZRF_LAT_OFF    = 1;   // input record to output record, ZREF_ON = 0
localparam MBT_ZRF_II         = 16;  // minimum spacing of input records
localparam MBT_ZRF_SCALE_W    = 32;  // entries per micrometre, Q8.24
localparam MBT_ZRF_SCALE_FRAC = 24;
localparam MBT_ZRF_ZFRAC_W    = 14;  // interpolation fraction
localparam MBT_ZRF_DEPTH      = 4096;
localparam MBT_ZRF_FIFO_DEPTH = 2;
localparam MBT_ZRF_FIFO_CNT_W = 2;
// verilog_format: on
