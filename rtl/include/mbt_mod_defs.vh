// ============================================================================
// mbt_mod_defs.vh : modulation unit constants
// ============================================================================

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off
localparam MBT_MOD_LAT        = 17;  // input record to output record
localparam MBT_MOD_II         = 16;  // minimum spacing of input records
localparam MBT_MOD_EXP2_LAT   = 5;   // exponent to mantissa
localparam MBT_MOD_WIN_LAT    = 12;  // target angle to window weight
localparam MBT_MOD_FIFO_DEPTH = 2;
localparam MBT_MOD_FIFO_CNT_W = 2;

// Exponent formats
localparam MBT_MOD_E_W        = 17;  // p_pred - p_ref, Q5.12
localparam MBT_MOD_U_W        = 36;  // e * L, 2^-29
localparam MBT_MOD_V_W        = 24;  // 2^-18
localparam MBT_MOD_Y_W        = 40;  // gamma * v, 2^-33
localparam MBT_MOD_X_W        = 22;  // exponent, Q6.16
localparam MBT_MOD_XFRAC      = 16;
localparam MBT_MOD_INT_W      = 6;   // integer part of the exponent
localparam MBT_MOD_MANT_W     = 16;  // 2^f, Q1.15
localparam MBT_MOD_LOG2E      = 189097;  // round(log2(e) * 2^17)
localparam MBT_MOD_LOG2E_W    = 18;

// Product formats
localparam MBT_MOD_Q1_W       = 32;  // mA_ref * ZFAC, 2^-18
localparam MBT_MOD_Q2_W       = 18;  // 2^f * w, 2^-17
localparam MBT_MOD_SUM_W      = 51;  // rounded product before the shift
localparam MBT_MOD_SHIFT_W    = 6;
localparam MBT_MOD_SHIFT_BASE = 31;  // shift = 31 - i
// verilog_format: on
