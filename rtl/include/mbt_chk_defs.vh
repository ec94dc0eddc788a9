// ============================================================================
// mbt_chk_defs.vh : checker constants and failed-check bits
// ============================================================================

localparam MBT_CHK_LAT = 6;  // input record to output record
localparam MBT_CHK_II = 16;  // minimum spacing of input records
localparam MBT_CHK_CAP_SAFE = 6;  // cap failure detection to safe state
localparam MBT_CHK_REF_DELAY = 3;  // limiter loop stage to checker input
localparam MBT_CHK_WD_W = 25;  // watchdog, 1.5 view periods
localparam MBT_CHK_BOUND_W = 17;  // heat bound C(P), saturating
localparam MBT_CHK_BOUND_MAX = 17'h1FFFF;
localparam MBT_CHK_RECIP_FRAC = 40;  // heat reciprocal scale, 2^40

// Failed-check vector
localparam MBT_CHK_FAIL_W = 7;
localparam MBT_CHK_FAIL_MIN = 0;
localparam MBT_CHK_FAIL_MAX = 1;
localparam MBT_CHK_FAIL_POWER = 2;
localparam MBT_CHK_FAIL_SLEW_UP = 3;
localparam MBT_CHK_FAIL_SLEW_DOWN = 4;
localparam MBT_CHK_FAIL_HEAT = 5;
localparam MBT_CHK_FAIL_BUDGET = 6;
