// ============================================================================
// mbt_reg_defs.vh : register map, fields and codes
// ============================================================================

// Included after mbt_defs.vh. Only localparams.

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off

// ----------------------------------------------------------------------------
// Address windows
// ----------------------------------------------------------------------------
localparam MBT_REG_AW              = 16;
localparam MBT_REG_WIN_REG_END     = 16'h0FFF;
localparam MBT_REG_WIN_ZTAB_BASE   = 16'h4000;
localparam MBT_REG_WIN_GTAB_BASE   = 16'h8000;

// ----------------------------------------------------------------------------
// Register word addresses (byte address >> 2)
// ----------------------------------------------------------------------------
localparam MBT_REG_WA_W            = 10;
localparam MBT_RA_FEATURE          = 10'h000;
localparam MBT_RA_CMD              = 10'h001;
localparam MBT_RA_STATUS           = 10'h002;
localparam MBT_RA_VAL_RESULT       = 10'h003;
localparam MBT_RA_INT_STATUS       = 10'h004;
localparam MBT_RA_INT_ENABLE       = 10'h005;
localparam MBT_RA_SEQ              = 10'h006;
localparam MBT_RA_HEAT_LIM         = 10'h007;
localparam MBT_RA_HEAT_CHK         = 10'h008;
localparam MBT_RA_COMMIT_COUNT     = 10'h009;
localparam MBT_RA_ECG_STATUS       = 10'h00C;
localparam MBT_RA_ECG_LAST_RR      = 10'h00D;
localparam MBT_RA_ECG_MEAN         = 10'h00E;
localparam MBT_RA_ECG_R_COUNT      = 10'h00F;
localparam MBT_RA_EVT_STATUS       = 10'h010;
localparam MBT_RA_EVT_HEAD         = 10'h011;
localparam MBT_RA_EVT_DATA         = 10'h012;
localparam MBT_RA_EVT_DROPS        = 10'h013;
localparam MBT_RA_GEOMETRY         = 10'h040;
localparam MBT_RA_NVIEWS           = 10'h041;
localparam MBT_RA_LOOKAHEAD        = 10'h042;
localparam MBT_RA_SCAN_MODE        = 10'h043;
localparam MBT_RA_KV_SEL           = 10'h044;
localparam MBT_RA_KV0              = 10'h048;
localparam MBT_RA_KV0_LIMITS       = 10'h049;
localparam MBT_RA_KV1              = 10'h04A;
localparam MBT_RA_KV1_LIMITS       = 10'h04B;
localparam MBT_RA_KV2              = 10'h04C;
localparam MBT_RA_KV2_LIMITS       = 10'h04D;
localparam MBT_RA_KV3              = 10'h04E;
localparam MBT_RA_KV3_LIMITS       = 10'h04F;
localparam MBT_RA_BHC_C1           = 10'h050;
localparam MBT_RA_BHC_C2           = 10'h051;
localparam MBT_RA_BHC_C3           = 10'h052;
localparam MBT_RA_HEAT_KCOOL       = 10'h054;
localparam MBT_RA_HEAT_KHEAT       = 10'h055;
localparam MBT_RA_HEAT_SHIFT       = 10'h056;
localparam MBT_RA_HEAT_INIT        = 10'h057;
localparam MBT_RA_ACK_DEADLINE     = 10'h058;
localparam MBT_RA_LOOP_LATENCY     = 10'h059;
localparam MBT_RA_VIEW_PERIOD      = 10'h05A;
localparam MBT_RA_FIT_DET_FLOOR    = 10'h05B;
localparam MBT_RA_ECG_CTRL         = 10'h060;
localparam MBT_RA_ECG_TOL          = 10'h061;
localparam MBT_RA_ECG_REFRACT      = 10'h062;
localparam MBT_RA_ECG_LOSS         = 10'h063;
localparam MBT_RA_MA_REF           = 10'h080;
localparam MBT_RA_GAMMA            = 10'h081;
localparam MBT_RA_P_REF            = 10'h082;
localparam MBT_RA_BLEND            = 10'h083;
localparam MBT_RA_ORGAN_START      = 10'h084;
localparam MBT_RA_ORGAN_WIDTH      = 10'h085;
localparam MBT_RA_ORGAN_RAMP       = 10'h086;
localparam MBT_RA_ORGAN_FLOOR      = 10'h087;
localparam MBT_RA_Z_ORIGIN         = 10'h088;
localparam MBT_RA_Z_SCALE          = 10'h089;
localparam MBT_RA_SLEW_UP          = 10'h08A;
localparam MBT_RA_SLEW_DOWN        = 10'h08B;
localparam MBT_RA_POWER_CAP        = 10'h08C;
localparam MBT_RA_HEAT_LIMIT       = 10'h08D;
localparam MBT_RA_BUDGET           = 10'h08E;
localparam MBT_RA_FALLBACK         = 10'h08F;
localparam MBT_RA_RB_TOL           = 10'h090;
localparam MBT_RA_RB_COUNT         = 10'h091;
localparam MBT_RA_OPP_WEIGHT       = 10'h092;
localparam MBT_RA_ECG_GATE         = 10'h094;
localparam MBT_RA_ECG_WINDOW       = 10'h095;
localparam MBT_RA_ECG_RAMP         = 10'h096;
localparam MBT_RA_ECG_FLOOR        = 10'h097;
localparam MBT_RA_DRV_PCAP_MA      = 10'h0C0;
localparam MBT_RA_DRV_HEAT_RECIP_LO = 10'h0C1;
localparam MBT_RA_DRV_HEAT_RECIP_HI = 10'h0C2;
localparam MBT_RA_DRV_NOM_INCR     = 10'h0C3;
localparam MBT_RA_DRV_WINDOW       = 10'h0C4;
localparam MBT_RA_DRV_ECG_SLOPE    = 10'h0C5;
localparam MBT_RA_STAT_ROTATIONS   = 10'h100;
localparam MBT_RA_STAT_INFO        = 10'h101;
localparam MBT_RA_STAT_VIEWS       = 10'h102;
localparam MBT_RA_STAT_ERRORS      = 10'h103;
localparam MBT_RA_STAT_FRAMES      = 10'h104;
localparam MBT_RA_STAT_ACKS        = 10'h105;
localparam MBT_RA_STAT_MONITOR     = 10'h106;
localparam MBT_RA_STAT_PRED        = 10'h107;
localparam MBT_RA_STAT_USED        = 10'h108;
localparam MBT_RA_STAT_CUTS        = 10'h109;
localparam MBT_RA_STAT_BOUND_PH    = 10'h10A;
localparam MBT_RA_STAT_BOUND_BF    = 10'h10B;
localparam MBT_RA_STAT_MA_RANGE    = 10'h10C;
localparam MBT_RA_STAT_MA_SUM      = 10'h10D;
localparam MBT_RA_STAT_HEAT_LIM    = 10'h10E;
localparam MBT_RA_STAT_HEAT_CHK    = 10'h10F;
localparam MBT_RA_STAT_METRIC_MAX  = 10'h110;
localparam MBT_RA_STAT_METRIC_SUM  = 10'h111;
localparam MBT_RA_STAT_ECG_BEATS   = 10'h112;
localparam MBT_RA_STAT_ECG_GATE    = 10'h113;

// ----------------------------------------------------------------------------
// Register fields
// ----------------------------------------------------------------------------
localparam MBT_FEAT_ORGAN_WINDOW   = 0;
localparam MBT_FEAT_ZREF           = 1;
localparam MBT_FEAT_OPPOSITE       = 2;
localparam MBT_FEAT_BEAM_HARDENING = 3;
localparam MBT_FEAT_READBACK       = 4;
localparam MBT_FEAT_ECG            = 5;
localparam MBT_FEAT_W              = 6;
localparam MBT_RELEASE_W           = 8;    // FEATURE 31:24 major, 23:16 minor
localparam [MBT_RELEASE_W-1:0] MBT_RELEASE_MAJOR = 8'd1;
localparam [MBT_RELEASE_W-1:0] MBT_RELEASE_MINOR = 8'd0;

localparam MBT_CMD_W               = 6;
localparam MBT_CMD_ENABLE          = 0;
localparam MBT_CMD_DISABLE         = 1;
localparam MBT_CMD_COMMIT          = 2;
localparam MBT_CMD_CANCEL          = 3;
localparam MBT_CMD_HIST_CLEAR      = 4;
localparam MBT_CMD_SAFE_CLEAR      = 5;

localparam MBT_ST_ENABLED          = 0;
localparam MBT_ST_ARMED            = 1;
localparam MBT_ST_ATTACHED         = 2;
localparam MBT_ST_DRAINED          = 3;
localparam MBT_ST_VBUSY            = 4;
localparam MBT_ST_SAFE             = 5;
localparam MBT_ST_HIST_KEPT        = 6;
localparam MBT_ST_FIRST            = 7;
localparam MBT_ST_CAUSE_LSB        = 8;

localparam MBT_VR_COMMIT           = 16;
localparam MBT_VR_DONE             = 17;

localparam MBT_INT_W               = 7;
localparam MBT_INT_EVT_PENDING     = 0;
localparam MBT_INT_EVT_OVERFLOW    = 1;
localparam MBT_INT_SAFE_ENTRY      = 2;
localparam MBT_INT_COMMIT_DONE     = 3;
localparam MBT_INT_COMMIT_REF      = 4;
localparam MBT_INT_ENABLE_REF      = 5;
localparam MBT_INT_ROT_CLOSE       = 6;

localparam MBT_EVS_OVERFLOW        = 8;
localparam MBT_EVH_SEQ_LSB         = 8;
localparam MBT_EVH_VALID           = 31;

localparam MBT_GEO_NRG_LSB         = 16;
localparam MBT_KVL_MAX_LSB         = 16;
localparam MBT_SCAN_HELICAL        = 0;
localparam MBT_SCAN_LEAD_LAST      = 1;

localparam MBT_ECGC_ENABLE         = 0;    // ECG_CTRL
localparam MBT_ECGC_MCODE_LSB      = 4;
localparam MBT_ECGW_END_LSB        = 16;   // ECG_WINDOW, start in 15:0
localparam MBT_ECGS_ENABLE         = 2;    // ECG_STATUS, state in 1:0
localparam MBT_ECGS_SET_VALID      = 3;
localparam MBT_ECGS_COUNT_LSB      = 4;

// ----------------------------------------------------------------------------
// APB refusal codes (event data 19:17)
// ----------------------------------------------------------------------------
localparam MBT_APBREF_W            = 3;
localparam MBT_APBREF_UNMAPPED     = 3'd0;
localparam MBT_APBREF_READ_ONLY    = 3'd1;
localparam MBT_APBREF_STROBE       = 3'd2;
localparam MBT_APBREF_STATIC       = 3'd3;
localparam MBT_APBREF_SHADOW       = 3'd4;
localparam MBT_APBREF_COMMAND      = 3'd5;
localparam MBT_APBREF_ECG_LOCKED   = 3'd6;
localparam MBT_APBREF_ECG_INVALID  = 3'd7;
localparam MBT_APBREF_WRITE_BIT    = 16;
localparam MBT_APBREF_CODE_LSB     = 17;

// ----------------------------------------------------------------------------
// Static ranges
// ----------------------------------------------------------------------------
localparam MBT_REG_CELLS_MAX       = 8192;  // NCH x NRG
localparam MBT_REG_PERIOD_MIN      = 21;

// ----------------------------------------------------------------------------
// Drain
// ----------------------------------------------------------------------------
localparam MBT_REG_DRAIN_QUIET     = 16;   // last record at the link to the drain
localparam MBT_REG_DRAIN_QUIET_W   = 5;

// ----------------------------------------------------------------------------
// Validation sequencer
// ----------------------------------------------------------------------------
localparam MBT_REG_MUL_STEPS       = 32;
localparam MBT_REG_DIV_STEPS       = 48;
localparam MBT_REG_VAL_LAT         = 151;  // decision cycle to result edge
localparam MBT_REG_HEAT_RECORDS    = 3;    // records ahead of an attach in the heat margin
localparam MBT_REG_SLOPE_STEPS     = 32;   // ECG ramp slope, run beside round 0

// ----------------------------------------------------------------------------
// Event buffering
// ----------------------------------------------------------------------------
localparam MBT_EVT_W               = 56;   // {data, seq, code}
localparam MBT_EVT_FIFO_DEPTH      = 32;
localparam MBT_EVT_FIFO_CNT_W      = 6;
localparam MBT_EVT_SRC_DEPTH       = 4;
localparam MBT_EVT_SRC_CNT_W       = 3;
localparam MBT_EVT_CHK_SOURCE      = 2;    // checker's place among the unit sources
localparam MBT_EVT_UNIT_SOURCES    = 4;
localparam MBT_EVT_ROT_DEPTH       = 2;    // rotation-close events waiting
localparam MBT_EVT_ROT_CNT_W       = 2;
localparam MBT_EVT_ECG_DEPTH       = 2;    // ECG events waiting
localparam MBT_EVT_ECG_CNT_W       = 2;

// ----------------------------------------------------------------------------
// Per-rotation statistics
// ----------------------------------------------------------------------------
// Counter index k is read in bits 16*(k%2)+15:16*(k%2) of register
// MBT_RA_STAT_VIEWS + k/2 up to k = 19, and of MBT_RA_STAT_ECG_BEATS +
// (k-20)/2 from k = 20.
localparam MBT_STAT_CNT_N          = 24;
localparam MBT_STAT_CNT_W          = 16;
localparam MBT_STAT_SUM_W          = 32;
localparam MBT_STAT_VIEWS          = 0;
localparam MBT_STAT_CRC_BAD        = 1;
localparam MBT_STAT_FRAME_ERR      = 2;
localparam MBT_STAT_RUNTS          = 3;
localparam MBT_STAT_FRAMES_NEW     = 4;
localparam MBT_STAT_RESENDS        = 5;
localparam MBT_STAT_ACKS_LATE      = 6;
localparam MBT_STAT_ACKS_UNKNOWN   = 7;
localparam MBT_STAT_RB_MISMATCH    = 8;
localparam MBT_STAT_SAFE_ENTRIES   = 9;
localparam MBT_STAT_PRED_ONLY      = 10;
localparam MBT_STAT_REF_ONLY       = 11;
localparam MBT_STAT_OPP_USED       = 12;
localparam MBT_STAT_FIT_USED       = 13;
localparam MBT_STAT_CAP_CUTS       = 14;
localparam MBT_STAT_BOUND_MAX      = 15;
localparam MBT_STAT_BOUND_POWER    = 16;
localparam MBT_STAT_BOUND_HEAT     = 17;
localparam MBT_STAT_BOUND_BUDGET   = 18;
localparam MBT_STAT_BOUND_FLOOR    = 19;
localparam MBT_STAT_ECG_R_WAVES    = 20;
localparam MBT_STAT_ECG_IGNORED    = 21;
localparam MBT_STAT_ECG_SUSPENDS   = 22;
localparam MBT_STAT_ECG_REDUCED    = 23;

localparam MBT_STAT_INFO_HEAD      = 0;
localparam MBT_STAT_INFO_TAIL      = 1;
localparam MBT_STAT_EVT_COUNT_W    = 30;   // close event data 29:0
localparam MBT_STAT_EVT_HEAD       = 30;
localparam MBT_STAT_EVT_TAIL       = 31;

localparam MBT_STAT_QUIET          = 16;   // cycles from the last record to a partial close
localparam MBT_STAT_QUIET_W        = 5;
localparam MBT_STAT_HEAT_TAP       = 4;    // record at the link to its updated heat
// verilog_format: on
