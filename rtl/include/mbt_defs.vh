// ============================================================================
// mbt_defs.vh : shared formats, fields and codes
// ============================================================================

// Included inside every module body, after the port list. Only localparams.

// Verible does not align declarations outside a module, so the columns
// below are kept by hand.
// verilog_format: off

// ----------------------------------------------------------------------------
// Formats
// ----------------------------------------------------------------------------
localparam MBT_SAMPLE_W       = 24;  // raw and corrected counts, I0
localparam MBT_P_W            = 16;  // line integral, metric, p_ref (Q4.12)
localparam MBT_P_FRAC         = 12;
localparam MBT_ANGLE_W        = 20;  // binary angle, 2^20 per revolution
localparam MBT_TRIG_W         = 16;  // sin 2theta, cos 2theta (Q1.14, signed)
localparam MBT_TRIG_FRAC      = 14;
localparam MBT_COUCH_W        = 32;  // signed micrometres
localparam MBT_MA_W           = 16;  // setpoint (Q12.4)
localparam MBT_MA_FRAC        = 4;
localparam MBT_KV_W           = 8;   // integer kV
localparam MBT_POWER_W        = 32;  // kV x setpoint
localparam MBT_Q15_W          = 16;  // gamma, blend, window floor (Q1.15)
localparam MBT_Q15_ONE        = 16'h8000;
localparam MBT_ZFAC_W         = 16;  // z reference factor (Q2.14)
localparam MBT_ZFAC_ONE       = 16'h4000;
localparam MBT_SEQ_W          = 16;
localparam MBT_VIEW_W         = 32;
localparam MBT_FLAGS_W        = 16;
localparam MBT_INCR_W         = 32;  // angle increment, counts with 12 fraction bits
localparam MBT_INCR_FRAC      = 12;
localparam MBT_HEAT_W         = 32;
localparam MBT_BUDGET_W       = 32;
localparam MBT_HEAT_RECIP_W   = 48;
localparam MBT_PHASE_W        = 16;  // cardiac phase, ramp (Q0.16)
localparam MBT_ECG_TIME_W     = 32;  // ECG timers and intervals, cycles

// ----------------------------------------------------------------------------
// Register fields and sample indices
// ----------------------------------------------------------------------------
localparam MBT_WORD_W         = 32;  // APB data and register word
localparam MBT_BHC_C_W        = 16;  // beam-hardening coefficient
localparam MBT_KCOOL_W        = 32;  // k_cool, a fraction of 2^32
localparam MBT_KHEAT_W        = 16;
localparam MBT_HEAT_SHIFT_W   = 6;
localparam MBT_DET_FLOOR_W    = 32;  // fit determinant floor
localparam MBT_Z_SCALE_W      = 32;  // entries per micrometre, Q8.24
localparam MBT_RB_COUNT_W     = 8;
localparam MBT_CH_W           = 10;  // channel of a sample, 0 to 1,023
localparam MBT_RG_W           = 3;   // row group of a sample, 0 to 7

// ----------------------------------------------------------------------------
// Geometry limits
// ----------------------------------------------------------------------------
localparam MBT_NCH_W          = 11;  // 16 to 1,024
localparam MBT_NRG_W          = 4;   // 1 to 8
localparam MBT_NVIEWS_W       = 13;  // 600 to 4,800, even
localparam MBT_LOOKAHEAD_W    = 9;   // 1 to 256
localparam MBT_WINDOW_W       = 12;  // N/2
localparam MBT_NCH_MIN        = 16;
localparam MBT_NCH_MAX        = 1024;
localparam MBT_NRG_MIN        = 1;
localparam MBT_NRG_MAX        = 8;
localparam MBT_NVIEWS_MIN     = 600;
localparam MBT_NVIEWS_MAX     = 4800;
localparam MBT_LOOKAHEAD_MIN  = 1;
localparam MBT_LOOKAHEAD_MAX  = 256;
localparam MBT_HEADER_BEATS   = 4;
localparam MBT_MIN_BEATS      = 21;  // shorter packets are runts
localparam MBT_KV_ENTRIES     = 4;
localparam MBT_KV_SEL_W       = 2;
localparam MBT_LOOP_LAT_W     = 9;   // readback loop latency, 0 to 511 frames
localparam MBT_DEADLINE_W     = 16;
localparam MBT_PERIOD_W       = 24;

// ----------------------------------------------------------------------------
// Preview header words
// ----------------------------------------------------------------------------
localparam MBT_HDR_VIEW       = 0;
localparam MBT_HDR_ANGLE      = 1;
localparam MBT_HDR_COUCH      = 2;
localparam MBT_HDR_I0         = 3;

// ----------------------------------------------------------------------------
// Sample stream from ingest (beat kinds)
// ----------------------------------------------------------------------------
localparam MBT_KIND_W         = 2;
localparam MBT_KIND_I0        = 2'd0;  // I0 of a new view, starts the view
localparam MBT_KIND_SAMPLE    = 2'd1;  // corrected sample
localparam MBT_KIND_CLOSE     = 2'd2;  // end of an accepted view, no data

// ----------------------------------------------------------------------------
// View record fields
// ----------------------------------------------------------------------------
localparam MBT_REC_SEQ_LSB    = 0;
localparam MBT_REC_VIEW_LSB   = 16;   // view number, header or predicted
localparam MBT_REC_TARGET_LSB = 48;   // target view number k+d
localparam MBT_REC_ANGLE_LSB  = 80;   // angle of the view, header or predicted
localparam MBT_REC_PANGLE_LSB = 100;  // predicted angle of the target view
localparam MBT_REC_PSIN_LSB   = 120;  // sin 2theta of the predicted angle
localparam MBT_REC_PCOS_LSB   = 136;  // cos 2theta of the predicted angle
localparam MBT_REC_COUCH_LSB  = 152;  // couch position, header or predicted
localparam MBT_REC_ZFAC_LSB   = 184;  // z reference factor
localparam MBT_REC_METRIC_LSB = 200;  // metric of the view
localparam MBT_REC_PPRED_LSB  = 216;  // predicted line integral of the target
localparam MBT_REC_MAREQ_LSB  = 232;  // modulation request
localparam MBT_REC_MALIM_LSB  = 248;  // limiter output
localparam MBT_REC_MAFIN_LSB  = 264;  // final setpoint
localparam MBT_REC_FLAGS_LSB  = 280;
localparam MBT_REC_W          = 296;

// ----------------------------------------------------------------------------
// Frame flags (record and frame)
// ----------------------------------------------------------------------------
localparam MBT_FLG_PRED_ONLY    = 0;   // view failed CRC or framing
localparam MBT_FLG_REF_ONLY     = 1;   // neither fit nor opposite view usable
localparam MBT_FLG_SAFE         = 2;   // sent in safe state
localparam MBT_FLG_CAP_CUT      = 3;   // a cap cut faster than the down slew
localparam MBT_FLG_SAFE_REDUCED = 4;   // safe setpoint below the fallback
localparam MBT_FLG_RESEND       = 5;
localparam MBT_FLG_CRC_BAD      = 6;
localparam MBT_FLG_FRAME_ERR    = 7;
localparam MBT_FLG_ROT_START    = 8;   // first view of a rotation
localparam MBT_FLG_COMMIT       = 9;   // carries a committed register set
localparam MBT_FLG_OPP_USED     = 10;  // opposite view entered the prediction
localparam MBT_FLG_FIT_USED     = 11;  // harmonic fit entered the prediction
localparam MBT_FLG_BOUND_LSB    = 12;  // limiter bound code, internal, never sent
localparam MBT_FLG_BOUND_W      = 3;
localparam MBT_FLG_ECG_REDUCED  = 15;  // ECG weight below 1.0
localparam MBT_FLG_SENT_MASK    = 16'h8FFF;  // flag bits a frame may carry

// ----------------------------------------------------------------------------
// Limiter bound codes (FLAGS bits 14:12 of a record)
// ----------------------------------------------------------------------------
localparam MBT_BOUND_NONE     = 3'd0;  // request or slew window decided
localparam MBT_BOUND_MAX      = 3'd1;
localparam MBT_BOUND_POWER    = 3'd2;
localparam MBT_BOUND_HEAT     = 3'd3;
localparam MBT_BOUND_BUDGET   = 3'd4;
localparam MBT_BOUND_FLOOR    = 3'd5;  // min of the active kV raised the value

// ----------------------------------------------------------------------------
// Safe-state causes
// ----------------------------------------------------------------------------
localparam MBT_CAUSE_W        = 8;
localparam MBT_CAUSE_CAP      = 0;  // command above a recomputed cap
localparam MBT_CAUSE_WATCHDOG = 1;  // no accepted view for 1.5 periods
localparam MBT_CAUSE_BACKWARD = 2;  // backward angle
localparam MBT_CAUSE_READBACK = 3;  // readback out of tolerance
localparam MBT_CAUSE_ACK      = 4;  // ack missing after one resend
localparam MBT_CAUSE_OVERFLOW = 5;  // frame queue or ack table overflow
localparam MBT_CAUSE_RESET    = 6;  // leaving reset

// ----------------------------------------------------------------------------
// Event codes
// ----------------------------------------------------------------------------
localparam MBT_EVT_CODE_W       = 8;
localparam MBT_EVT_DATA_W       = 32;
localparam MBT_EVT_NONE         = 8'h00;
localparam MBT_EVT_CRC_FAIL     = 8'h01;  // data: received CRC word
localparam MBT_EVT_FRAME_ERR    = 8'h02;  // data: packet length in beats
localparam MBT_EVT_RUNT         = 8'h03;  // data: packet length in beats
localparam MBT_EVT_CAP_CUT      = 8'h04;  // data: {request, limited}
localparam MBT_EVT_SAFE_ENTRY   = 8'h05;  // data: cause bits
localparam MBT_EVT_ACK_UNKNOWN  = 8'h06;  // data: acknowledged sequence
localparam MBT_EVT_ACK_LATE     = 8'h07;  // data: acknowledged sequence
localparam MBT_EVT_RESEND       = 8'h08;  // data: resent sequence
localparam MBT_EVT_COMMIT_REF   = 8'h09;  // data: refusal reasons
localparam MBT_EVT_APB_REF      = 8'h0A;  // data: address
localparam MBT_EVT_COMMIT_DONE  = 8'h0B;  // data: completed commit count
localparam MBT_EVT_ENABLE_REF   = 8'h0C;  // data: refusal reasons
localparam MBT_EVT_SAFE_CLEAR   = 8'h0D;  // data: cause bits cleared
localparam MBT_EVT_SAFE_REDUCED = 8'h0E;  // data: {fallback, sent}
localparam MBT_EVT_CHK_FAIL     = 8'h0F;  // data: {failed checks, command}
localparam MBT_EVT_ROT_CLOSE    = 8'h10;  // data: {tail, head, rotation count}
localparam MBT_EVT_ECG_SUSPEND  = 8'h11;  // data: {late, time since normal R wave}
localparam MBT_EVT_ECG_CLEAR    = 8'h12;  // data: {reason, time}
localparam MBT_EVT_ECG_GATING   = 8'h13;  // data: mean R-R interval

// ----------------------------------------------------------------------------
// Validation refusal reasons
// ----------------------------------------------------------------------------
localparam MBT_REF_W              = 16;
localparam MBT_REF_MIN_MAX        = 0;   // min above max
localparam MBT_REF_MIN_POWER      = 1;   // min above the power cap
localparam MBT_REF_MIN_HEAT       = 2;   // min above the heat equilibrium
localparam MBT_REF_MIN_BUDGET     = 3;   // N x min above the budget
localparam MBT_REF_FB_RANGE       = 4;   // fallback outside [min, max]
localparam MBT_REF_FB_POWER       = 5;
localparam MBT_REF_FB_HEAT        = 6;
localparam MBT_REF_FB_BUDGET      = 7;
localparam MBT_REF_HEAT_LOWERED   = 8;   // not used, replaced by MBT_REF_HEAT_BELOW
localparam MBT_REF_BUDGET_LOWERED = 9;   // budget lowered over a kept history
localparam MBT_REF_STATIC_RANGE   = 10;  // a static field out of its range
localparam MBT_REF_HEAT_BELOW     = 11;  // heat limit below the present heat
localparam MBT_REF_NOT_DRAINED    = 12;  // views of the last scan still in flight
localparam MBT_REF_ECG_FLOOR      = 13;  // ECG floor above 1.0
localparam MBT_REF_ECG_WINDOW     = 14;  // ECG window start equal to end
localparam MBT_REF_ECG_RAMP       = 15;  // ECG ramps wider than the outside

// ----------------------------------------------------------------------------
// Table access
// ----------------------------------------------------------------------------
localparam MBT_GTAB_AW        = 13;  // gain, offset and mask table
localparam MBT_GTAB_W         = 32;
localparam MBT_GTAB_MASK_BIT  = 31;
localparam MBT_GTAB_OFS_LSB   = 16;  // 15-bit offset in bits 30:16
localparam MBT_GTAB_OFS_W     = 15;
localparam MBT_GTAB_GAIN_LSB  = 0;   // Q2.14 gain in bits 15:0
localparam MBT_GTAB_GAIN_W    = 16;
localparam MBT_ZTAB_AW        = 12;
localparam MBT_ZTAB_W         = 16;
localparam MBT_TAB_RD_LAT     = 2;   // table read data valid this many cycles after the request

// ----------------------------------------------------------------------------
// Shared pipelines
// ----------------------------------------------------------------------------
localparam MBT_SINCOS_LAT     = 3;   // mbt_sincos, angle in to sin and cos out
// verilog_format: on
