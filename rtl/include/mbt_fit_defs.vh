// ============================================================================
// mbt_fit_defs.vh : fit unit widths and timing
// ============================================================================

// ----------------------------------------------------------------------------
// Timing
// ----------------------------------------------------------------------------
localparam MBT_FIT_SUM_LAT    = 7;   // record in to its updated sums
localparam MBT_FIT_SOLVE_LAT  = 17;  // sums to fit value
localparam MBT_FIT_BLEND_LAT  = 2;   // fit value to record out
localparam MBT_FIT_LAT        = MBT_FIT_SUM_LAT + MBT_FIT_SOLVE_LAT + MBT_FIT_BLEND_LAT;
localparam MBT_FIT_II         = 8;   // smallest record spacing
localparam MBT_FIT_QUEUE      = 4;   // records in flight
localparam MBT_FIT_QUEUE_W    = 3;

// ----------------------------------------------------------------------------
// Ring entry
// ----------------------------------------------------------------------------
localparam MBT_FIT_ENTRY_W    = 37;
localparam MBT_FIT_ENT_P_LSB  = 0;
localparam MBT_FIT_ENT_A_LSB  = 16;
localparam MBT_FIT_ENT_VALID  = 36;
localparam MBT_FIT_VIEWS_W    = 13;  // views since load, saturating
localparam MBT_FIT_VIEWS_MAX  = 13'h1FFF;

// ----------------------------------------------------------------------------
// Running sums, wide enough for 4,097 terms
// ----------------------------------------------------------------------------
localparam MBT_FIT_N_W        = 13;
localparam MBT_FIT_S1_W       = 28;  // Sc, Ss
localparam MBT_FIT_S2_W       = 42;  // Scc, Sss, Scs
localparam MBT_FIT_SP_W       = 30;  // Sp
localparam MBT_FIT_SPT_W      = 43;  // Spc, Sps

// ----------------------------------------------------------------------------
// Solve
// ----------------------------------------------------------------------------
localparam MBT_FIT_OP_W       = 18;  // every multiplier operand
localparam MBT_FIT_PROD_W     = 36;
localparam MBT_FIT_COF_W      = 36;
localparam MBT_FIT_DET_W      = 38;
localparam MBT_FIT_U_W        = 35;
localparam MBT_FIT_NUM_W      = 38;
localparam MBT_FIT_DETQ_W     = 58;  // D' * 2^q
localparam MBT_FIT_SHIFT_W    = 6;
localparam MBT_FIT_SEED_W     = 17;
localparam MBT_FIT_RECIP_ONE  = 36'h4_0000_0000;  // 2^34
localparam MBT_FIT_Y_MAX      = 17'h1FFFF;
