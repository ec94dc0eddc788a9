// ============================================================================
// mbt_fit_defs.vh : fit unit widths and timing
// ============================================================================

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off
// ----------------------------------------------------------------------------
// Timing
// ----------------------------------------------------------------------------
localparam MBT_FIT_SUM_LAT    = 7;   // record in to its updated sums
localparam MBT_FIT_SOLVE_LAT  = 16;  // sums to fit value
localparam MBT_FIT_BLEND_LAT  = 2;   // fit value to record out
localparam MBT_FIT_LAT        = MBT_FIT_SUM_LAT + MBT_FIT_SOLVE_LAT + MBT_FIT_BLEND_LAT;
localparam MBT_FIT_II         = 16;  // smallest record spacing, one solve
localparam MBT_FIT_QUEUE      = 2;   // records in flight
localparam MBT_FIT_QUEUE_W    = 2;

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
localparam MBT_FIT_Y_MAX      = 17'h1FFFF;
localparam MBT_FIT_RESID_W    = 27;  // low bits of 2^34 - M*Y0, |R| < 2^26

// ----------------------------------------------------------------------------
// Solve steps, one cycle each, started by the sums of a record
// ----------------------------------------------------------------------------
localparam MBT_FIT_STEP_W     = 4;
localparam MBT_FIT_STEP_IDLE  = 4'd0;   // also the scaling cycle
localparam MBT_FIT_STEP_COF_A = 4'd1;   // cofactor products
localparam MBT_FIT_STEP_COF_B = 4'd2;
localparam MBT_FIT_STEP_COF_C = 4'd3;
localparam MBT_FIT_STEP_COF_D = 4'd4;   // last cofactor differences
localparam MBT_FIT_STEP_COF_N = 4'd5;   // cofactor normalization
localparam MBT_FIT_STEP_DET_A = 4'd6;   // determinant products
localparam MBT_FIT_STEP_DET_B = 4'd7;   // determinant sum
localparam MBT_FIT_STEP_SEED  = 4'd8;   // mantissa and reciprocal seed
localparam MBT_FIT_STEP_CHECK = 4'd9;   // M * Y0
localparam MBT_FIT_STEP_RESID = 4'd10;  // residual, vector normalization
localparam MBT_FIT_STEP_CORR  = 4'd11;  // Newton-Raphson product, numerator products
localparam MBT_FIT_STEP_RECIP = 4'd12;  // reciprocal, numerator sum
localparam MBT_FIT_STEP_NUM_N = 4'd13;  // numerator normalization
localparam MBT_FIT_STEP_FINAL = 4'd14;  // N' * Y
localparam MBT_FIT_STEP_ROUND = 4'd15;  // fit value
// verilog_format: on
