// ============================================================================
// mbt_ecg_defs.vh : ECG gating unit constants
// ============================================================================

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off
localparam MBT_ECG_TRIG_LAT     = 3;   // pin high in cycle P to detection in P + 3
localparam MBT_ECG_REC_OFS      = 11;  // reference time to sample cycle
localparam MBT_ECG_LAT          = 8;   // sample cycle to weight of the record
localparam MBT_ECG_SET_LAT      = 40;  // history change to set switch, at most
localparam MBT_ECG_REFRACT_MIN  = 64;  // smallest valid refractory time
localparam MBT_ECG_QUEUE_DEPTH  = 8;   // weight queue entries
localparam MBT_ECG_II           = 16;  // minimum spacing of records

// Formats
localparam MBT_ECG_MCODE_W      = 2;   // M = 2^MCODE intervals, 1 to 8
localparam MBT_ECG_HIST_MAX     = 8;
localparam MBT_ECG_COUNT_W      = 4;   // intervals held, 0 to 8
localparam MBT_ECG_TOL_W        = 17;  // Q0.16, 0x10000 is 1.0
localparam MBT_ECG_TOL_ONE      = 17'h10000;
localparam MBT_ECG_SUM_W        = 35;  // eight intervals at the largest loss timeout
localparam MBT_ECG_THR_W        = 34;  // L1, H1, L2, H2
localparam MBT_ECG_RECIP_W      = 32;  // reciprocal of the mean, 2^31 to 2^32 - 1
localparam MBT_ECG_LEAD_W       = 5;   // q, leading one of the mean
localparam MBT_ECG_ELAPSED_W    = 33;  // E = A + d x VIEW_PERIOD
localparam MBT_ECG_SLOPE_W      = 32;  // K, ramp slope

// Internal widths and step counts
localparam MBT_ECG_PTR_W        = 3;   // history ring index
localparam MBT_ECG_DIV_STEPS    = 32;  // quotient bits of the reciprocal
localparam MBT_ECG_STEP_W       = 6;   // step counters of divider and multiplier
localparam MBT_ECG_TOLPROD_W    = 49;  // mean x tol before the shift by 16
localparam MBT_ECG_TOLERANCE_W  = 33;  // t = mean x tol / 2^16
localparam MBT_ECG_DIST_W       = 17;  // distance to the window, 1 to 2^16

// States
localparam MBT_ECG_ST_W         = 2;
localparam MBT_ECG_ST_ACQUIRE   = 2'd0;
localparam MBT_ECG_ST_GATING    = 2'd1;
localparam MBT_ECG_ST_SUSPENDED = 2'd2;

// Clear reasons in MBT_EVT_ECG_CLEAR data bits 31:30
localparam MBT_ECG_CLR_LOSS     = 2'd0;
localparam MBT_ECG_CLR_RWAVE    = 2'd1;
localparam MBT_ECG_CLR_PASSED   = 2'd2;
// verilog_format: on
