// ============================================================================
// mbt_log_defs.vh : log unit formats and latencies
// ============================================================================

// Included inside mbt_log modules after mbt_defs.vh. Only localparams.

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off

// ----------------------------------------------------------------------------
// Latency
// ----------------------------------------------------------------------------
localparam MBT_LOG_LAT         = 12;  // input beat to output beat, both builds
localparam MBT_LOG_LN_LAT      = 6;   // input beat to p and the L0 load
localparam MBT_LOG_BHC_LAT     = 6;   // p to p'

// ----------------------------------------------------------------------------
// Logarithm
// ----------------------------------------------------------------------------
localparam MBT_LOG_EXP_W       = 5;   // leading-one position, 0 to 23
localparam MBT_LOG_IDX_W       = 10;  // table index
localparam MBT_LOG_FRAC_W      = 13;  // interpolation fraction
localparam MBT_LOG_LN_FRAC     = 20;  // fraction bits of L and the table
localparam MBT_LOG_LN_W        = 25;  // L, unsigned Q5.20
localparam MBT_LOG_DIFF_W      = 26;  // L0 - L, signed
localparam MBT_LOG_TAB_VAL_W   = 20;  // T[i], unsigned Q0.20
localparam MBT_LOG_TAB_STEP_W  = 11;  // D[i] = T[i+1] - T[i]
localparam MBT_LOG_TAB_W       = 31;  // {T[i], D[i]}
localparam MBT_LOG_PROD_W      = 24;  // D[i] x t
localparam MBT_LOG_LN2_Q20     = 726817;
localparam MBT_LOG_P_SHIFT     = 8;   // Q5.20 to Q4.12

// ----------------------------------------------------------------------------
// Beam-hardening correction
// ----------------------------------------------------------------------------
localparam MBT_LOG_BHC_C_W     = 16;  // c1 Q2.14 unsigned, c2 2^-18, c3 2^-22
localparam MBT_LOG_BHC_OP_W    = 17;  // p as a signed operand
localparam MBT_LOG_BHC_A_W     = 33;  // p x c3, 2^-34
localparam MBT_LOG_BHC_H_W     = 18;  // h1 2^-18, h2 2^-14
localparam MBT_LOG_BHC_B_W     = 35;  // p x h1 2^-30, p x h2 2^-26
localparam MBT_LOG_BHC_H_SHIFT = 16;  // product to the next Horner term
localparam MBT_LOG_BHC_P_SHIFT = 14;  // last product to Q4.12
// verilog_format: on
