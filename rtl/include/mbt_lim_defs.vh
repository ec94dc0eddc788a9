// ============================================================================
// mbt_lim_defs.vh : limiter constants
// ============================================================================

localparam MBT_LIM_LAT = 8;  // input record to output record
localparam MBT_LIM_II = 16;  // minimum spacing of input records
localparam MBT_LIM_LOOP_STAGE = 5;  // stage that reads fsnap, S and ref
localparam MBT_LIM_LOOP = 11;  // final setpoint to the next final setpoint
localparam MBT_LIM_RING_DEPTH = 8192;  // budget ring entries
localparam MBT_LIM_RING_AW = 13;
localparam MBT_LIM_K_W = 24;  // kV x k_heat
localparam MBT_LIM_KHEAT_W = 16;  // k_heat
localparam MBT_LIM_KCOOL_W = 32;  // k_cool, a fraction of 2^32
localparam MBT_LIM_SHIFT_W = 6;  // heat product shift
localparam MBT_LIM_LIMB_W = 16;  // operand half of a heat product
localparam MBT_LIM_AHEAT_W = 40;  // kV x m x k_heat
localparam MBT_LIM_BOUND_W = 17;  // heat bound C(P), saturating
localparam MBT_LIM_BOUND_MAX = 17'h1FFFF;
localparam MBT_LIM_RECIP_FRAC = 40;  // heat reciprocal scale, 2^40
localparam MBT_LIM_TICK_QUIET = 8;  // cycles after a final setpoint without cooling
localparam MBT_LIM_OUTST_W = 2;  // records between limiter input and final setpoint
