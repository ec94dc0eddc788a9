/* ============================================================================
 * mbt_regs.h : Maybole-ATCM register map for software
 * ============================================================================ */

#ifndef MBT_REGS_H
#define MBT_REGS_H

/* ----------------------------------------------------------------------------
 * Address windows
 * ---------------------------------------------------------------------------- */
#define MBT_REG_WINDOW_BASE        0x0000u
#define MBT_REG_WINDOW_END         0x0FFFu
#define MBT_ZTAB_BASE              0x4000u
#define MBT_ZTAB_ENTRIES           4096u
#define MBT_GTAB_BASE              0x8000u
#define MBT_GTAB_ENTRIES           8192u
#define MBT_ZTAB_ADDR(i)           (MBT_ZTAB_BASE + 4u * (unsigned)(i))
#define MBT_GTAB_ADDR(i)           (MBT_GTAB_BASE + 4u * (unsigned)(i))
#define MBT_STATS_BASE             0x0400u
#define MBT_STATS_END              0x04FFu  /* 0x0450 and above unmapped */

/* ----------------------------------------------------------------------------
 * Register addresses
 * ---------------------------------------------------------------------------- */
#define MBT_FEATURE                0x0000u
#define MBT_CMD                    0x0004u
#define MBT_STATUS                 0x0008u
#define MBT_VAL_RESULT             0x000Cu
#define MBT_INT_STATUS             0x0010u
#define MBT_INT_ENABLE             0x0014u
#define MBT_SEQ                    0x0018u
#define MBT_HEAT_LIM               0x001Cu
#define MBT_HEAT_CHK               0x0020u
#define MBT_COMMIT_COUNT           0x0024u
#define MBT_ECG_STATUS             0x0030u
#define MBT_ECG_LAST_RR            0x0034u
#define MBT_ECG_MEAN               0x0038u
#define MBT_ECG_R_COUNT            0x003Cu
#define MBT_EVT_STATUS             0x0040u
#define MBT_EVT_HEAD               0x0044u
#define MBT_EVT_DATA               0x0048u
#define MBT_EVT_DROPS              0x004Cu

#define MBT_GEOMETRY               0x0100u
#define MBT_NVIEWS                 0x0104u
#define MBT_LOOKAHEAD              0x0108u
#define MBT_SCAN_MODE              0x010Cu
#define MBT_KV_SEL                 0x0110u
#define MBT_KV0                    0x0120u
#define MBT_KV0_LIMITS             0x0124u
#define MBT_KV1                    0x0128u
#define MBT_KV1_LIMITS             0x012Cu
#define MBT_KV2                    0x0130u
#define MBT_KV2_LIMITS             0x0134u
#define MBT_KV3                    0x0138u
#define MBT_KV3_LIMITS             0x013Cu
#define MBT_KV(n)                  (MBT_KV0 + 8u * (unsigned)(n))
#define MBT_KV_LIMITS(n)           (MBT_KV0_LIMITS + 8u * (unsigned)(n))
#define MBT_BHC_C1                 0x0140u
#define MBT_BHC_C2                 0x0144u
#define MBT_BHC_C3                 0x0148u
#define MBT_HEAT_KCOOL             0x0150u
#define MBT_HEAT_KHEAT             0x0154u
#define MBT_HEAT_SHIFT             0x0158u
#define MBT_HEAT_INIT              0x015Cu
#define MBT_ACK_DEADLINE           0x0160u
#define MBT_LOOP_LATENCY           0x0164u
#define MBT_VIEW_PERIOD            0x0168u
#define MBT_FIT_DET_FLOOR          0x016Cu
#define MBT_ECG_CTRL               0x0180u
#define MBT_ECG_TOL                0x0184u
#define MBT_ECG_REFRACT            0x0188u
#define MBT_ECG_LOSS               0x018Cu

#define MBT_MA_REF                 0x0200u
#define MBT_GAMMA                  0x0204u
#define MBT_P_REF                  0x0208u
#define MBT_BLEND                  0x020Cu
#define MBT_ORGAN_START            0x0210u
#define MBT_ORGAN_WIDTH            0x0214u
#define MBT_ORGAN_RAMP             0x0218u
#define MBT_ORGAN_FLOOR            0x021Cu
#define MBT_Z_ORIGIN               0x0220u
#define MBT_Z_SCALE                0x0224u
#define MBT_SLEW_UP                0x0228u
#define MBT_SLEW_DOWN              0x022Cu
#define MBT_POWER_CAP              0x0230u
#define MBT_HEAT_LIMIT             0x0234u
#define MBT_BUDGET                 0x0238u
#define MBT_FALLBACK               0x023Cu
#define MBT_RB_TOL                 0x0240u
#define MBT_RB_COUNT               0x0244u
#define MBT_OPP_WEIGHT             0x0248u
#define MBT_ECG_GATE               0x0250u
#define MBT_ECG_WINDOW             0x0254u
#define MBT_ECG_RAMP               0x0258u
#define MBT_ECG_FLOOR              0x025Cu

#define MBT_DRV_PCAP_MA            0x0300u
#define MBT_DRV_HEAT_RECIP_LO      0x0304u
#define MBT_DRV_HEAT_RECIP_HI      0x0308u
#define MBT_DRV_NOM_INCR           0x030Cu
#define MBT_DRV_WINDOW             0x0310u
#define MBT_DRV_ECG_SLOPE          0x0314u

#define MBT_STAT_ROTATIONS         0x0400u
#define MBT_STAT_INFO              0x0404u
#define MBT_STAT_VIEWS             0x0408u
#define MBT_STAT_ERRORS            0x040Cu
#define MBT_STAT_FRAMES            0x0410u
#define MBT_STAT_ACKS              0x0414u
#define MBT_STAT_MONITOR           0x0418u
#define MBT_STAT_PRED              0x041Cu
#define MBT_STAT_USED              0x0420u
#define MBT_STAT_CUTS              0x0424u
#define MBT_STAT_BOUND_PH          0x0428u
#define MBT_STAT_BOUND_BF          0x042Cu
#define MBT_STAT_MA_RANGE          0x0430u
#define MBT_STAT_MA_SUM            0x0434u
#define MBT_STAT_HEAT_LIM          0x0438u
#define MBT_STAT_HEAT_CHK          0x043Cu
#define MBT_STAT_METRIC_MAX        0x0440u
#define MBT_STAT_METRIC_SUM        0x0444u
#define MBT_STAT_ECG_BEATS         0x0448u
#define MBT_STAT_ECG_GATE          0x044Cu

/* ----------------------------------------------------------------------------
 * FEATURE
 * ---------------------------------------------------------------------------- */
#define MBT_FEATURE_ORGAN_WINDOW   (1u << 0)
#define MBT_FEATURE_ZREF           (1u << 1)
#define MBT_FEATURE_OPPOSITE       (1u << 2)
#define MBT_FEATURE_BEAM_HARDENING (1u << 3)
#define MBT_FEATURE_READBACK       (1u << 4)
#define MBT_FEATURE_ECG            (1u << 5)
#define MBT_FEATURE_MAJOR(v)       (((v) >> 24) & 0xFFu)
#define MBT_FEATURE_MINOR(v)       (((v) >> 16) & 0xFFu)
#define MBT_RELEASE_MAJOR          1u
#define MBT_RELEASE_MINOR          0u

/* ----------------------------------------------------------------------------
 * CMD, exactly one bit per write
 * ---------------------------------------------------------------------------- */
#define MBT_CMD_ENABLE             (1u << 0)
#define MBT_CMD_DISABLE            (1u << 1)
#define MBT_CMD_COMMIT             (1u << 2)
#define MBT_CMD_CANCEL             (1u << 3)
#define MBT_CMD_HIST_CLEAR         (1u << 4)
#define MBT_CMD_SAFE_CLEAR         (1u << 5)

/* ----------------------------------------------------------------------------
 * STATUS
 * ---------------------------------------------------------------------------- */
#define MBT_STATUS_ENABLED         (1u << 0)
#define MBT_STATUS_ARMED           (1u << 1)
#define MBT_STATUS_ATTACHED        (1u << 2)
#define MBT_STATUS_DRAINED         (1u << 3)
#define MBT_STATUS_VBUSY           (1u << 4)
#define MBT_STATUS_SAFE            (1u << 5)
#define MBT_STATUS_HIST_KEPT       (1u << 6)
#define MBT_STATUS_FIRST           (1u << 7)
#define MBT_STATUS_CAUSE_SHIFT     8u
#define MBT_STATUS_CAUSE_MASK      (0xFFu << MBT_STATUS_CAUSE_SHIFT)

/* safe-state cause bits within STATUS.CAUSE */
#define MBT_CAUSE_CAP              (1u << 0)
#define MBT_CAUSE_WATCHDOG         (1u << 1)
#define MBT_CAUSE_BACKWARD         (1u << 2)
#define MBT_CAUSE_READBACK         (1u << 3)
#define MBT_CAUSE_ACK              (1u << 4)
#define MBT_CAUSE_OVERFLOW         (1u << 5)
#define MBT_CAUSE_RESET            (1u << 6)

/* ----------------------------------------------------------------------------
 * VAL_RESULT and refusal reasons
 * ---------------------------------------------------------------------------- */
#define MBT_VAL_REASONS_MASK       0xFFFFu
#define MBT_VAL_COMMIT             (1u << 16)
#define MBT_VAL_DONE               (1u << 17)

#define MBT_REF_MIN_MAX            (1u << 0)
#define MBT_REF_MIN_POWER          (1u << 1)
#define MBT_REF_MIN_HEAT           (1u << 2)
#define MBT_REF_MIN_BUDGET         (1u << 3)
#define MBT_REF_FB_RANGE           (1u << 4)
#define MBT_REF_FB_POWER           (1u << 5)
#define MBT_REF_FB_HEAT            (1u << 6)
#define MBT_REF_FB_BUDGET          (1u << 7)
#define MBT_REF_HEAT_LOWERED       (1u << 8)
#define MBT_REF_BUDGET_LOWERED     (1u << 9)
#define MBT_REF_STATIC_RANGE       (1u << 10)
#define MBT_REF_HEAT_BELOW         (1u << 11)
#define MBT_REF_NOT_DRAINED        (1u << 12)
#define MBT_REF_ECG_FLOOR          (1u << 13)
#define MBT_REF_ECG_WINDOW         (1u << 14)
#define MBT_REF_ECG_RAMP           (1u << 15)

/* ----------------------------------------------------------------------------
 * INT_STATUS and INT_ENABLE
 * ---------------------------------------------------------------------------- */
#define MBT_INT_EVT_PENDING        (1u << 0)
#define MBT_INT_EVT_OVERFLOW       (1u << 1)
#define MBT_INT_SAFE_ENTRY         (1u << 2)
#define MBT_INT_COMMIT_DONE        (1u << 3)
#define MBT_INT_COMMIT_REF         (1u << 4)
#define MBT_INT_ENABLE_REF         (1u << 5)
#define MBT_INT_ROT_CLOSE          (1u << 6)
#define MBT_INT_ALL                0x7Fu

/* ----------------------------------------------------------------------------
 * SEQ
 * ---------------------------------------------------------------------------- */
#define MBT_SEQ_ING_SHIFT          0u
#define MBT_SEQ_ING_MASK           0x0000FFFFu
#define MBT_SEQ_GLK_SHIFT          16u
#define MBT_SEQ_GLK_MASK           0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Events
 * ---------------------------------------------------------------------------- */
#define MBT_EVT_STATUS_COUNT_MASK  0x3Fu
#define MBT_EVT_STATUS_OVERFLOW    (1u << 8)
#define MBT_EVT_HEAD_CODE_SHIFT    0u
#define MBT_EVT_HEAD_CODE_MASK     0x000000FFu
#define MBT_EVT_HEAD_SEQ_SHIFT     8u
#define MBT_EVT_HEAD_SEQ_MASK      0x00FFFF00u
#define MBT_EVT_HEAD_VALID         (1u << 31)
#define MBT_EVT_FIFO_DEPTH         32u

#define MBT_EVT_CRC_FAIL           0x01u
#define MBT_EVT_FRAME_ERR          0x02u
#define MBT_EVT_RUNT               0x03u
#define MBT_EVT_CAP_CUT            0x04u
#define MBT_EVT_SAFE_ENTRY         0x05u
#define MBT_EVT_ACK_UNKNOWN        0x06u
#define MBT_EVT_ACK_LATE           0x07u
#define MBT_EVT_RESEND             0x08u
#define MBT_EVT_COMMIT_REF         0x09u
#define MBT_EVT_APB_REF            0x0Au
#define MBT_EVT_COMMIT_DONE        0x0Bu
#define MBT_EVT_ENABLE_REF         0x0Cu
#define MBT_EVT_SAFE_CLEAR         0x0Du
#define MBT_EVT_SAFE_REDUCED       0x0Eu
#define MBT_EVT_CHK_FAIL           0x0Fu
#define MBT_EVT_ROT_CLOSE          0x10u
#define MBT_EVT_ECG_SUSPEND        0x11u
#define MBT_EVT_ECG_CLEAR          0x12u
#define MBT_EVT_ECG_GATING         0x13u

/* MBT_EVT_ROT_CLOSE data */
#define MBT_ROTEVT_COUNT_MASK      0x3FFFFFFFu  /* STAT_ROTATIONS after the close */
#define MBT_ROTEVT_HEAD            (1u << 30)
#define MBT_ROTEVT_TAIL            (1u << 31)

/* MBT_EVT_ECG_SUSPEND data */
#define MBT_ECGEVT_SUSPEND_TIME_MASK  0x7FFFFFFFu  /* time since the last normal R wave */
#define MBT_ECGEVT_SUSPEND_LATE       (1u << 31)

/* MBT_EVT_ECG_CLEAR data, MBT_EVT_ECG_GATING carries the mean */
#define MBT_ECGEVT_CLEAR_TIME_MASK    0x3FFFFFFFu
#define MBT_ECGEVT_CLEAR_REASON_SHIFT 30u
#define MBT_ECGEVT_CLEAR_REASON_MASK  (0x3u << MBT_ECGEVT_CLEAR_REASON_SHIFT)
#define MBT_ECG_CLEAR_LOSS            0u
#define MBT_ECG_CLEAR_RWAVE           1u
#define MBT_ECG_CLEAR_PASSED          2u

/* MBT_EVT_APB_REF data */
#define MBT_APBREF_ADDR_MASK       0x0000FFFFu
#define MBT_APBREF_WRITE           (1u << 16)
#define MBT_APBREF_CODE_SHIFT      17u
#define MBT_APBREF_CODE_MASK       (0x7u << MBT_APBREF_CODE_SHIFT)
#define MBT_APBREF_UNMAPPED        0u
#define MBT_APBREF_READ_ONLY       1u
#define MBT_APBREF_STROBE          2u
#define MBT_APBREF_STATIC          3u
#define MBT_APBREF_SHADOW          4u
#define MBT_APBREF_COMMAND         5u
#define MBT_APBREF_ECG_LOCKED      6u
#define MBT_APBREF_ECG_INVALID     7u

/* ----------------------------------------------------------------------------
 * Static register fields
 * ---------------------------------------------------------------------------- */
#define MBT_GEOMETRY_NCH_SHIFT     0u
#define MBT_GEOMETRY_NCH_MASK      0x000007FFu
#define MBT_GEOMETRY_NRG_SHIFT     16u
#define MBT_GEOMETRY_NRG_MASK      0x000F0000u
#define MBT_NVIEWS_MASK            0x00001FFFu
#define MBT_LOOKAHEAD_MASK         0x000001FFu
#define MBT_SCAN_MODE_HELICAL      (1u << 0)
#define MBT_SCAN_MODE_LEAD_LAST    (1u << 1)
#define MBT_KV_SEL_MASK            0x00000003u
#define MBT_KV_MASK                0x000000FFu
#define MBT_KV_LIMITS_MIN_SHIFT    0u
#define MBT_KV_LIMITS_MIN_MASK     0x0000FFFFu
#define MBT_KV_LIMITS_MAX_SHIFT    16u
#define MBT_KV_LIMITS_MAX_MASK     0xFFFF0000u
#define MBT_BHC_MASK               0x0000FFFFu
#define MBT_HEAT_KHEAT_MASK        0x0000FFFFu
#define MBT_HEAT_SHIFT_MASK        0x0000003Fu
#define MBT_ACK_DEADLINE_MASK      0x0000FFFFu
#define MBT_LOOP_LATENCY_MASK      0x000001FFu
#define MBT_VIEW_PERIOD_MASK       0x00FFFFFFu
#define MBT_ECG_CTRL_ENABLE        (1u << 0)
#define MBT_ECG_CTRL_MCODE_SHIFT   4u
#define MBT_ECG_CTRL_MCODE_MASK    0x00000030u  /* M = 2^MCODE intervals */
#define MBT_ECG_TOL_MASK           0x0001FFFFu  /* Q0.16 */
#define MBT_ECG_TOL_ONE            0x00010000u

/* ----------------------------------------------------------------------------
 * Shadow register fields
 * ---------------------------------------------------------------------------- */
#define MBT_MA_MASK                0x0000FFFFu  /* Q12.4 setpoints */
#define MBT_Q15_MASK               0x0000FFFFu  /* gamma, blend, floor, opposite weight */
#define MBT_P_REF_MASK             0x0000FFFFu  /* Q4.12 */
#define MBT_ANGLE_MASK             0x000FFFFFu  /* organ start, width, ramp */
#define MBT_RB_COUNT_MASK          0x000000FFu
#define MBT_ECG_GATE_ON            (1u << 0)
#define MBT_ECG_WINDOW_START_SHIFT 0u
#define MBT_ECG_WINDOW_START_MASK  0x0000FFFFu  /* Q0.16 */
#define MBT_ECG_WINDOW_END_SHIFT   16u
#define MBT_ECG_WINDOW_END_MASK    0xFFFF0000u
#define MBT_ECG_RAMP_MASK          0x0000FFFFu  /* Q0.16 */
#define MBT_ECG_FLOOR_MASK         0x0000FFFFu  /* Q1.15 */
#define MBT_ECG_FLOOR_ONE          0x00008000u

/* ----------------------------------------------------------------------------
 * Derived constants
 * ---------------------------------------------------------------------------- */
#define MBT_DRV_PCAP_MA_MASK       0x0000FFFFu
#define MBT_DRV_HEAT_RECIP_HI_MASK 0x0000FFFFu
#define MBT_DRV_WINDOW_MASK        0x00000FFFu

/* ----------------------------------------------------------------------------
 * ECG status
 * ---------------------------------------------------------------------------- */
#define MBT_ECG_STATUS_STATE_MASK  0x00000003u
#define MBT_ECG_STATUS_ENABLE      (1u << 2)
#define MBT_ECG_STATUS_SET_VALID   (1u << 3)
#define MBT_ECG_STATUS_COUNT_SHIFT 4u
#define MBT_ECG_STATUS_COUNT_MASK  0x000000F0u  /* intervals in the history */
#define MBT_ECG_ST_ACQUIRE         0u
#define MBT_ECG_ST_GATING          1u
#define MBT_ECG_ST_SUSPENDED       2u

/* ----------------------------------------------------------------------------
 * Statistics snapshot
 * ---------------------------------------------------------------------------- */
#define MBT_STAT_INFO_HEAD         (1u << 0)
#define MBT_STAT_INFO_TAIL         (1u << 1)
#define MBT_STAT_COUNT_MAX         0xFFFFu
#define MBT_STAT_SUM_MAX           0xFFFFFFFFu

/* 16-bit fields */
#define MBT_STAT_VIEWS_VIEWS_SHIFT              0u
#define MBT_STAT_VIEWS_VIEWS_MASK               0x0000FFFFu
#define MBT_STAT_VIEWS_CRC_BAD_SHIFT            16u
#define MBT_STAT_VIEWS_CRC_BAD_MASK             0xFFFF0000u
#define MBT_STAT_ERRORS_FRAME_ERR_SHIFT         0u
#define MBT_STAT_ERRORS_FRAME_ERR_MASK          0x0000FFFFu
#define MBT_STAT_ERRORS_RUNTS_SHIFT             16u
#define MBT_STAT_ERRORS_RUNTS_MASK              0xFFFF0000u
#define MBT_STAT_FRAMES_NEW_SHIFT               0u
#define MBT_STAT_FRAMES_NEW_MASK                0x0000FFFFu
#define MBT_STAT_FRAMES_RESENDS_SHIFT           16u
#define MBT_STAT_FRAMES_RESENDS_MASK            0xFFFF0000u
#define MBT_STAT_ACKS_LATE_SHIFT                0u
#define MBT_STAT_ACKS_LATE_MASK                 0x0000FFFFu
#define MBT_STAT_ACKS_UNKNOWN_SHIFT             16u
#define MBT_STAT_ACKS_UNKNOWN_MASK              0xFFFF0000u
#define MBT_STAT_MONITOR_RB_MISMATCH_SHIFT      0u
#define MBT_STAT_MONITOR_RB_MISMATCH_MASK       0x0000FFFFu
#define MBT_STAT_MONITOR_SAFE_ENTRIES_SHIFT     16u
#define MBT_STAT_MONITOR_SAFE_ENTRIES_MASK      0xFFFF0000u
#define MBT_STAT_PRED_PRED_ONLY_SHIFT           0u
#define MBT_STAT_PRED_PRED_ONLY_MASK            0x0000FFFFu
#define MBT_STAT_PRED_REF_ONLY_SHIFT            16u
#define MBT_STAT_PRED_REF_ONLY_MASK             0xFFFF0000u
#define MBT_STAT_USED_OPP_SHIFT                 0u
#define MBT_STAT_USED_OPP_MASK                  0x0000FFFFu
#define MBT_STAT_USED_FIT_SHIFT                 16u
#define MBT_STAT_USED_FIT_MASK                  0xFFFF0000u
#define MBT_STAT_CUTS_CAP_CUTS_SHIFT            0u
#define MBT_STAT_CUTS_CAP_CUTS_MASK             0x0000FFFFu
#define MBT_STAT_CUTS_BOUND_MAX_SHIFT           16u
#define MBT_STAT_CUTS_BOUND_MAX_MASK            0xFFFF0000u
#define MBT_STAT_BOUND_PH_POWER_SHIFT           0u
#define MBT_STAT_BOUND_PH_POWER_MASK            0x0000FFFFu
#define MBT_STAT_BOUND_PH_HEAT_SHIFT            16u
#define MBT_STAT_BOUND_PH_HEAT_MASK             0xFFFF0000u
#define MBT_STAT_BOUND_BF_BUDGET_SHIFT          0u
#define MBT_STAT_BOUND_BF_BUDGET_MASK           0x0000FFFFu
#define MBT_STAT_BOUND_BF_FLOOR_SHIFT           16u
#define MBT_STAT_BOUND_BF_FLOOR_MASK            0xFFFF0000u
#define MBT_STAT_MA_RANGE_MIN_SHIFT             0u
#define MBT_STAT_MA_RANGE_MIN_MASK              0x0000FFFFu
#define MBT_STAT_MA_RANGE_MAX_SHIFT             16u
#define MBT_STAT_MA_RANGE_MAX_MASK              0xFFFF0000u
#define MBT_STAT_METRIC_MAX_MASK                0x0000FFFFu
#define MBT_STAT_ECG_BEATS_R_WAVES_SHIFT        0u
#define MBT_STAT_ECG_BEATS_R_WAVES_MASK         0x0000FFFFu
#define MBT_STAT_ECG_BEATS_IGNORED_SHIFT        16u
#define MBT_STAT_ECG_BEATS_IGNORED_MASK         0xFFFF0000u
#define MBT_STAT_ECG_GATE_SUSPENDS_SHIFT        0u
#define MBT_STAT_ECG_GATE_SUSPENDS_MASK         0x0000FFFFu
#define MBT_STAT_ECG_GATE_REDUCED_SHIFT         16u
#define MBT_STAT_ECG_GATE_REDUCED_MASK          0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Static ranges checked at enable
 * ---------------------------------------------------------------------------- */
#define MBT_NCH_MIN                16u
#define MBT_NCH_MAX                1024u
#define MBT_NRG_MIN                1u
#define MBT_NRG_MAX                8u
#define MBT_CELLS_MAX              8192u
#define MBT_NVIEWS_MIN             600u
#define MBT_NVIEWS_MAX             4800u
#define MBT_LOOKAHEAD_MIN          1u
#define MBT_LOOKAHEAD_MAX          256u
#define MBT_VIEW_PERIOD_MIN        21u

/* checked when ECG_CTRL bit 0 is written */
#define MBT_ECG_REFRACT_MIN        64u

#endif /* MBT_REGS_H */
