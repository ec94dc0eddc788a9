// ============================================================================
// mbt_ang_defs.vh : angle unit constants
// ============================================================================

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off
localparam MBT_ANG_LAT      = 10;  // input record to output record
localparam MBT_ANG_II       = 16;  // minimum spacing of input records
localparam MBT_ANG_DIV_LAT  = 17;  // divider start to quotient
localparam MBT_ANG_REV_W    = 12;  // revolution part of the unwrapped angle
localparam MBT_ANG_UNWRAP_W = 32;
localparam MBT_ANG_CNT_W    = 16;  // views of a rotation, saturating
localparam MBT_ANG_DIVD_W   = 34;  // dividend, padded to an even width
localparam MBT_ANG_ADV_W    = 21;  // advance of one rotation
// verilog_format: on
