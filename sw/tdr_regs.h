/* tdr receiver register map, byte offsets from the APB base */
#ifndef TDR_REGS_H
#define TDR_REGS_H

/* Access types */
#define TDR_ACCESS_RO 0u
#define TDR_ACCESS_RW 1u
#define TDR_ACCESS_W1C 2u
#define TDR_ACCESS_W1P 3u

/* Regions */
#define TDR_REGION_CTL_BASE 0x0000u
#define TDR_REGION_SHADOW_BASE 0x0100u
#define TDR_REGION_COUNTER_BASE 0x0400u
#define TDR_REGION_MONITOR_BASE 0x0500u
#define TDR_REGION_TAP_BASE 0x0600u
#define TDR_REGION_CAPTURE_CTRL_BASE 0x0700u
#define TDR_REGION_CAPTURE_DATA_BASE 0x8000u
#define TDR_REGION_CAPTURE_DATA_END 0xC000u

/* Control and status */
#define TDR_ID 0x000u
#define TDR_ID_VALUE 0x54445210u
#define TDR_ID_TAG_SHIFT 8u
#define TDR_ID_TAG_MASK 0xFFFFFF00u
#define TDR_ID_MAJOR_SHIFT 4u
#define TDR_ID_MAJOR_MASK 0x000000F0u
#define TDR_ID_MINOR_MASK 0x0000000Fu
#define TDR_PARAM 0x004u
#define TDR_PARAM_SYM_PER_CLK_MASK 0x000000FFu
#define TDR_LATENCY 0x008u
#define TDR_LATENCY_CLOCKS_MASK 0x0000FFFFu

#define TDR_CTRL 0x010u
#define TDR_CTRL_ARM (1u << 0)
#define TDR_CTRL_DISARM (1u << 1)
#define TDR_CTRL_LOAD_NOW (1u << 2)
#define TDR_CTRL_SOFT_RESTART (1u << 3)

#define TDR_ARM_FRAME 0x014u
#define TDR_ARM_FRAME_MASK 0x0000FFFFu

#define TDR_STATUS 0x018u
#define TDR_STATUS_ACQ_MASK 0x00000007u
#define TDR_STATUS_ACQ_SHIFT 0
#define TDR_STATUS_LINK_UP (1u << 3)
#define TDR_STATUS_LOS (1u << 4)
#define TDR_STATUS_ARM_PENDING (1u << 5)
#define TDR_STATUS_IN_FLIGHT (1u << 6)
#define TDR_STATUS_POL_SWAP (1u << 7)

/* STATUS.ACQ values */
#define TDR_ACQ_RESET 0u
#define TDR_ACQ_TIMING 1u
#define TDR_ACQ_EQUALIZE 2u
#define TDR_ACQ_CARRIER 3u
#define TDR_ACQ_SEARCH 4u
#define TDR_ACQ_UP 5u

#define TDR_FRAME 0x01Cu
#define TDR_FRAME_NEXT_MASK 0x0000FFFFu
#define TDR_FRAME_NEXT_SHIFT 0
#define TDR_FRAME_PEND_MASK 0xFFFF0000u
#define TDR_FRAME_PEND_SHIFT 16

#define TDR_COMMIT_INDEX_LO 0x020u
#define TDR_COMMIT_INDEX_HI 0x024u
#define TDR_COMMIT_INDEX_HI_MASK 0x0000FFFFu
#define TDR_COMMIT_LANE 0x028u
#define TDR_COMMIT_LANE_MASK 0x0000003Fu

#define TDR_IRQ_STATUS 0x040u
#define TDR_IRQ_ENABLE 0x044u
#define TDR_IRQ_ARM_REFUSED (1u << 0)
#define TDR_IRQ_ARM_LATE (1u << 1)
#define TDR_IRQ_ARM_CANCELLED (1u << 2)
#define TDR_IRQ_COMMITTED (1u << 3)
#define TDR_IRQ_COMMIT_DONE (1u << 4)
#define TDR_IRQ_LOAD_DONE (1u << 5)
#define TDR_IRQ_LINK_UP (1u << 6)
#define TDR_IRQ_LINK_DOWN (1u << 7)
#define TDR_IRQ_LOS (1u << 8)
#define TDR_IRQ_REPORT_MISMATCH (1u << 9)
#define TDR_IRQ_ASSIGN_FLIP (1u << 10)
#define TDR_IRQ_OVERRUN (1u << 11)
#define TDR_IRQ_TRACK_LOST (1u << 12)
#define TDR_IRQ_ALL 0x00001FFFu

/* Shadow configuration, one field per register */
#define TDR_FORMAT 0x100u
#define TDR_FRAME_LEN 0x104u
#define TDR_FE_DC_SHIFT 0x140u
#define TDR_FE_SKEW_XI 0x144u
#define TDR_FE_SKEW_XQ 0x148u
#define TDR_FE_SKEW_YI 0x14Cu
#define TDR_FE_SKEW_YQ 0x150u
#define TDR_FE_AGC_TARGET 0x154u
#define TDR_FE_AGC_SHIFT 0x158u
#define TDR_FE_LOS_THRESHOLD 0x15Cu
#define TDR_FE_LOS_HOLD 0x160u
#define TDR_TR_KP_SHIFT 0x180u
#define TDR_TR_KI_SHIFT 0x184u
#define TDR_TR_KC_SHIFT 0x188u
#define TDR_TR_PRESET_ENABLE 0x18Cu
#define TDR_EQ_MU_SHIFT 0x1C0u
#define TDR_EQ_BLOCK_LOG2 0x1C4u
#define TDR_EQ_RADIUS 0x1C8u
#define TDR_EQ_CONVERGE_THRESHOLD 0x1CCu
#define TDR_PAL_PPM_HOLD 0x200u
#define TDR_FOE_BLOCK_LOG2 0x240u
#define TDR_FOE_LO_ENABLE 0x244u
#define TDR_FOE_LO_SHIFT 0x248u
#define TDR_FOE_LO_SLEW 0x24Cu
#define TDR_CPE_WINDOW 0x280u
#define TDR_CPE_WINDOW_FINE 0x284u
#define TDR_CPE_SLIP_THRESHOLD 0x288u

/*
 * The timing loop shifts and the frequency estimator block reset to values
 * that depend on N. Define
 * TDR_LOG2_N (log2 of PARAM.SYM_PER_CLK) before including this header for a
 * build other than N = 8.
 */
#ifndef TDR_LOG2_N
#define TDR_LOG2_N 3u
#endif
#define TDR_TR_KI_SHIFT_RESET (4u + (TDR_LOG2_N))
#define TDR_TR_KC_SHIFT_RESET (3u + (TDR_LOG2_N))
#define TDR_FOE_BLOCK_LOG2_RESET (11u - (TDR_LOG2_N))

/* FORMAT values */
#define TDR_FMT_PM_QPSK 0u
#define TDR_FMT_PM_16QAM 1u
#define TDR_FMT_PS_QPSK 2u
#define TDR_FMT_SP_128QAM 3u
#define TDR_FMT_PPM_QPSK 4u

/* Link settings, applied in ACQ_RESET */
#define TDR_LINK_POL_DELAY 0x2C0u
/* Any other value than 0 or MIN to MAX, in the whole word, is refused */
#define TDR_LINK_POL_DELAY_MIN 8u
#define TDR_LINK_POL_DELAY_MAX 32u
#define TDR_LINK_POL_DELAY_LEGAL(d) \
  ((d) == 0u || ((d) >= TDR_LINK_POL_DELAY_MIN && (d) <= TDR_LINK_POL_DELAY_MAX))
#define TDR_LINK_REPORT_DELAY 0x2C4u
#define TDR_LINK_FLIP_TIMEOUT 0x2C8u

/*
 * Dispersion equalizer tables: 4N entries of {IM, RE}, each Q1.14. Every
 * CDC_COEF access advances CDC_INDEX.INDEX by one, modulo 256.
 */
#define TDR_CDC_CTRL 0x300u
#define TDR_CDC_CTRL_SWAP (1u << 0)
#define TDR_CDC_STATUS 0x304u
#define TDR_CDC_STATUS_SWAP_PENDING (1u << 0)
#define TDR_CDC_STATUS_SWAP_DONE (1u << 1)
#define TDR_CDC_INDEX 0x308u
#define TDR_CDC_INDEX_INDEX_MASK 0x000000FFu
#define TDR_CDC_INDEX_STANDBY (1u << 8)
#define TDR_CDC_COEF 0x30Cu
#define TDR_CDC_COEF_RE_MASK 0x0000FFFFu
#define TDR_CDC_COEF_IM_SHIFT 16
#define TDR_CDC_COEF_FRAC_BITS 14
#define TDR_CDC_COEF_WORD(re, im) \
  (((unsigned)(im) & 0xFFFFu) << TDR_CDC_COEF_IM_SHIFT | ((unsigned)(re) & 0xFFFFu))
#define TDR_CDC_SWAP_COUNT 0x310u
#define TDR_CDC_ENTRIES(n) (4u * (unsigned)(n))

/* Event counters */
#define TDR_CNT_SLIP_DROP 0x400u
#define TDR_CNT_SLIP_INSERT 0x404u
#define TDR_CNT_CPE_SLIP_X 0x408u
#define TDR_CNT_CPE_SLIP_Y 0x40Cu
#define TDR_CNT_EQ_SINGULAR 0x410u
#define TDR_CNT_PPM_FIX 0x414u
#define TDR_CNT_LEAD_SWAP 0x418u
#define TDR_CNT_OVERRUN 0x41Cu
#define TDR_CNT_ERASED 0x420u
#define TDR_CNT_REPORT 0x424u
#define TDR_CNT_REPORT_MISMATCH 0x428u
#define TDR_CNT_ASSIGN_FLIP 0x42Cu
#define TDR_CNT_ARM_REFUSED 0x430u
#define TDR_CNT_ARM_LATE 0x434u
#define TDR_CNT_ARM_CANCELLED 0x438u
#define TDR_CNT_COMMIT 0x43Cu
#define TDR_CNT_CDC_SATURATED 0x440u
#define TDR_CNT_CLEAR 0x4FCu
#define TDR_CNT_CLEAR_ALL (1u << 0)

/* Monitor readouts */
#define TDR_EVM_CTRL 0x500u
#define TDR_EVM_CTRL_HOLD (1u << 0)
#define TDR_EVM_BEATS 0x504u
#define TDR_EVM_SEQ 0x508u
#define TDR_EVM_ERROR_X_LO 0x510u
#define TDR_EVM_ERROR_X_HI 0x514u
#define TDR_EVM_REF_X_LO 0x518u
#define TDR_EVM_REF_X_HI 0x51Cu
#define TDR_EVM_ERROR_Y_LO 0x520u
#define TDR_EVM_ERROR_Y_HI 0x524u
#define TDR_EVM_REF_Y_LO 0x528u
#define TDR_EVM_REF_Y_HI 0x52Cu
#define TDR_FREQ 0x540u
#define TDR_SYNTH_WORD 0x544u
#define TDR_TIMING_ERROR 0x548u
#define TDR_FE_POWER 0x54Cu
#define TDR_FE_GAIN_XI 0x550u
#define TDR_FE_GAIN_YI 0x554u
#define TDR_UNIT_STATUS 0x558u
#define TDR_UNIT_STATUS_LOS (1u << 0)
#define TDR_UNIT_STATUS_TR_LOCKED (1u << 1)
#define TDR_UNIT_STATUS_EQ_CONVERGED (1u << 2)
#define TDR_UNIT_STATUS_FOE_LOCKED (1u << 3)
#define TDR_UNIT_STATUS_CPE_LOCKED (1u << 4)
#define TDR_UNIT_STATUS_TR_TRACK_LOST (1u << 5)
#define TDR_SYM_COUNT_LO 0x560u
#define TDR_SYM_COUNT_HI 0x564u
#define TDR_FE_GAIN_XQ 0x568u
#define TDR_FE_GAIN_YQ 0x56Cu

/* Timing readouts: Farrow phase in 2^-18 sample and the index it belongs to */
#define TDR_TR_PHASE 0x570u
#define TDR_TR_PHASE_FRAC_BITS 18
#define TDR_TR_PHASE_INDEX_LO 0x574u
#define TDR_TR_PHASE_INDEX_HI 0x578u
#define TDR_TR_LOCK_INDEX_LO 0x580u
#define TDR_TR_LOCK_INDEX_HI 0x584u

/* Tap snapshot: filter f (0 h_xx, 1 h_xy, 2 h_yx, 3 h_yy), tap k */
#define TDR_TAP_FILTERS 4u
#define TDR_TAPS 9u
#define TDR_TAP(f, k) (0x600u + 4u * (9u * (unsigned)(f) + (unsigned)(k)))
#define TDR_TAP_RE_MASK 0x0000FFFFu
#define TDR_TAP_IM_SHIFT 16
#define TDR_TAP_CTRL 0x6F0u
#define TDR_TAP_CTRL_SNAPSHOT (1u << 0)
#define TDR_TAP_STATUS 0x6F4u
#define TDR_TAP_STATUS_DONE (1u << 0)
#define TDR_TAP_STATUS_BUSY (1u << 1)

/* Capture of 4096 symbols from an exact index */
#define TDR_CAPTURE_SYMBOLS 4096u
#define TDR_CAPTURE_CTRL 0x700u
#define TDR_CAPTURE_CTRL_ARM (1u << 0)
#define TDR_CAPTURE_CTRL_CANCEL (1u << 1)
#define TDR_CAPTURE_CONFIG 0x704u
#define TDR_CAPTURE_CONFIG_SOURCE (1u << 0)
#define TDR_CAPTURE_CONFIG_SHIFT_MASK 0x00000070u
#define TDR_CAPTURE_CONFIG_SHIFT_SHIFT 4
#define TDR_CAPTURE_SOURCE_EQ 0u
#define TDR_CAPTURE_SOURCE_CPE 1u
#define TDR_CAPTURE_INDEX_LO 0x708u
#define TDR_CAPTURE_INDEX_HI 0x70Cu
#define TDR_CAPTURE_STATUS 0x710u
#define TDR_CAPTURE_STATUS_STATE_MASK 0x00000003u
#define TDR_CAPTURE_STATUS_REFUSED (1u << 4)
#define TDR_CAPTURE_STATUS_CANCELLED (1u << 5)

/* CAPTURE_STATUS.STATE values */
#define TDR_CAPTURE_IDLE 0u
#define TDR_CAPTURE_WAIT 1u
#define TDR_CAPTURE_FILL 2u
#define TDR_CAPTURE_DONE 3u

/* Word k holds symbol T + k, each component signed 8 bits */
#define TDR_CAPTURE_DATA(k) (0x8000u + 4u * (unsigned)(k))
#define TDR_CAPTURE_X_RE_SHIFT 0
#define TDR_CAPTURE_X_IM_SHIFT 8
#define TDR_CAPTURE_Y_RE_SHIFT 16
#define TDR_CAPTURE_Y_IM_SHIFT 24

/*
 * Every fixed register as X(name, offset, access, reset, mask). mask has a 1
 * for every implemented bit. PARAM and LATENCY depend on the build and have
 * reset 0 here. Live status and readouts hold their reset value only until
 * the datapath runs. CDC_COEF is a window on the tables, not a register: its
 * reset is entry 0 of the zero-dispersion table, and every access moves
 * CDC_INDEX on.
 */
#define TDR_REG_LIST(X)                                                      \
  X(ID, 0x000u, TDR_ACCESS_RO, 0x54445210u, 0xFFFFFFFFu)                     \
  X(PARAM, 0x004u, TDR_ACCESS_RO, 0x0u, 0x000000FFu)                         \
  X(LATENCY, 0x008u, TDR_ACCESS_RO, 0x0u, 0x0000FFFFu)                       \
  X(CTRL, 0x010u, TDR_ACCESS_W1P, 0x0u, 0x0000000Fu)                         \
  X(ARM_FRAME, 0x014u, TDR_ACCESS_RW, 0x0u, 0x0000FFFFu)                     \
  X(STATUS, 0x018u, TDR_ACCESS_RO, 0x0u, 0x000000FFu)                        \
  X(FRAME, 0x01Cu, TDR_ACCESS_RO, 0x0u, 0xFFFFFFFFu)                         \
  X(COMMIT_INDEX_LO, 0x020u, TDR_ACCESS_RO, 0x0u, 0xFFFFFFFFu)               \
  X(COMMIT_INDEX_HI, 0x024u, TDR_ACCESS_RO, 0x0u, 0x0000FFFFu)               \
  X(COMMIT_LANE, 0x028u, TDR_ACCESS_RO, 0x0u, 0x0000003Fu)                   \
  X(IRQ_STATUS, 0x040u, TDR_ACCESS_W1C, 0x0u, 0x00001FFFu)                   \
  X(IRQ_ENABLE, 0x044u, TDR_ACCESS_RW, 0x0u, 0x00001FFFu)                    \
  X(FORMAT, 0x100u, TDR_ACCESS_RW, 0u, 0x00000007u)                          \
  X(FRAME_LEN, 0x104u, TDR_ACCESS_RW, 16384u, 0x00FFFFFFu)                   \
  X(FE_DC_SHIFT, 0x140u, TDR_ACCESS_RW, 8u, 0x0000000Fu)                     \
  X(FE_SKEW_XI, 0x144u, TDR_ACCESS_RW, 0u, 0x000000FFu)                      \
  X(FE_SKEW_XQ, 0x148u, TDR_ACCESS_RW, 0u, 0x000000FFu)                      \
  X(FE_SKEW_YI, 0x14Cu, TDR_ACCESS_RW, 0u, 0x000000FFu)                      \
  X(FE_SKEW_YQ, 0x150u, TDR_ACCESS_RW, 0u, 0x000000FFu)                      \
  X(FE_AGC_TARGET, 0x154u, TDR_ACCESS_RW, 16384u, 0x0000FFFFu)               \
  X(FE_AGC_SHIFT, 0x158u, TDR_ACCESS_RW, 9u, 0x0000000Fu)                    \
  X(FE_LOS_THRESHOLD, 0x15Cu, TDR_ACCESS_RW, 16u, 0x0000FFFFu)               \
  X(FE_LOS_HOLD, 0x160u, TDR_ACCESS_RW, 256u, 0x0000FFFFu)                   \
  X(TR_KP_SHIFT, 0x180u, TDR_ACCESS_RW, 2u, 0x0000001Fu)                     \
  X(TR_KI_SHIFT, 0x184u, TDR_ACCESS_RW, TDR_TR_KI_SHIFT_RESET, 0x0000001Fu)  \
  X(TR_KC_SHIFT, 0x188u, TDR_ACCESS_RW, TDR_TR_KC_SHIFT_RESET, 0x0000001Fu)  \
  X(TR_PRESET_ENABLE, 0x18Cu, TDR_ACCESS_RW, 1u, 0x00000001u)                \
  X(EQ_MU_SHIFT, 0x1C0u, TDR_ACCESS_RW, 7u, 0x0000000Fu)                     \
  X(EQ_BLOCK_LOG2, 0x1C4u, TDR_ACCESS_RW, 2u, 0x0000000Fu)                   \
  X(EQ_RADIUS, 0x1C8u, TDR_ACCESS_RW, 32768u, 0x0000FFFFu)                   \
  X(EQ_CONVERGE_THRESHOLD, 0x1CCu, TDR_ACCESS_RW, 14336u, 0x0000FFFFu)       \
  X(PAL_PPM_HOLD, 0x200u, TDR_ACCESS_RW, 256u, 0x0000FFFFu)                  \
  X(FOE_BLOCK_LOG2, 0x240u, TDR_ACCESS_RW, TDR_FOE_BLOCK_LOG2_RESET, 0x0000000Fu) \
  X(FOE_LO_ENABLE, 0x244u, TDR_ACCESS_RW, 0u, 0x00000001u)                   \
  X(FOE_LO_SHIFT, 0x248u, TDR_ACCESS_RW, 8u, 0x0000000Fu)                    \
  X(FOE_LO_SLEW, 0x24Cu, TDR_ACCESS_RW, 0u, 0x0000FFFFu)                     \
  X(CPE_WINDOW, 0x280u, TDR_ACCESS_RW, 32u, 0x000001FFu)                     \
  X(CPE_WINDOW_FINE, 0x284u, TDR_ACCESS_RW, 64u, 0x000001FFu)                \
  X(CPE_SLIP_THRESHOLD, 0x288u, TDR_ACCESS_RW, 6144u, 0x0000FFFFu)           \
  X(LINK_POL_DELAY, 0x2C0u, TDR_ACCESS_RW, 0u, 0x0000003Fu)                  \
  X(LINK_REPORT_DELAY, 0x2C4u, TDR_ACCESS_RW, 16u, 0x0000FFFFu)              \
  X(LINK_FLIP_TIMEOUT, 0x2C8u, TDR_ACCESS_RW, 65536u, 0x00FFFFFFu)           \
  X(CDC_CTRL, 0x300u, TDR_ACCESS_W1P, 0u, 0x00000001u)                       \
  X(CDC_STATUS, 0x304u, TDR_ACCESS_W1C, 0u, 0x00000003u)                     \
  X(CDC_INDEX, 0x308u, TDR_ACCESS_RW, 0u, 0x000001FFu)                       \
  X(CDC_COEF, 0x30Cu, TDR_ACCESS_RW, 0x00004000u, 0xFFFFFFFFu)               \
  X(CDC_SWAP_COUNT, 0x310u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                  \
  X(CNT_SLIP_DROP, 0x400u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                   \
  X(CNT_SLIP_INSERT, 0x404u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                 \
  X(CNT_CPE_SLIP_X, 0x408u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                  \
  X(CNT_CPE_SLIP_Y, 0x40Cu, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                  \
  X(CNT_EQ_SINGULAR, 0x410u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                 \
  X(CNT_PPM_FIX, 0x414u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                     \
  X(CNT_LEAD_SWAP, 0x418u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                   \
  X(CNT_OVERRUN, 0x41Cu, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                     \
  X(CNT_ERASED, 0x420u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                      \
  X(CNT_REPORT, 0x424u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                      \
  X(CNT_REPORT_MISMATCH, 0x428u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)             \
  X(CNT_ASSIGN_FLIP, 0x42Cu, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                 \
  X(CNT_ARM_REFUSED, 0x430u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                 \
  X(CNT_ARM_LATE, 0x434u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                    \
  X(CNT_ARM_CANCELLED, 0x438u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)               \
  X(CNT_COMMIT, 0x43Cu, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                      \
  X(CNT_CDC_SATURATED, 0x440u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)               \
  X(CNT_CLEAR, 0x4FCu, TDR_ACCESS_W1P, 0u, 0x00000001u)                      \
  X(EVM_CTRL, 0x500u, TDR_ACCESS_RW, 0u, 0x00000001u)                        \
  X(EVM_BEATS, 0x504u, TDR_ACCESS_RW, 1024u, 0x0000FFFFu)                    \
  X(EVM_SEQ, 0x508u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                         \
  X(EVM_ERROR_X_LO, 0x510u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                  \
  X(EVM_ERROR_X_HI, 0x514u, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                  \
  X(EVM_REF_X_LO, 0x518u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                    \
  X(EVM_REF_X_HI, 0x51Cu, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                    \
  X(EVM_ERROR_Y_LO, 0x520u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                  \
  X(EVM_ERROR_Y_HI, 0x524u, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                  \
  X(EVM_REF_Y_LO, 0x528u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                    \
  X(EVM_REF_Y_HI, 0x52Cu, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                    \
  X(FREQ, 0x540u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                            \
  X(SYNTH_WORD, 0x544u, TDR_ACCESS_RO, 0u, 0x00FFFFFFu)                      \
  X(TIMING_ERROR, 0x548u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                    \
  X(FE_POWER, 0x54Cu, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                        \
  X(FE_GAIN_XI, 0x550u, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                      \
  X(FE_GAIN_YI, 0x554u, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                      \
  X(UNIT_STATUS, 0x558u, TDR_ACCESS_RO, 0u, 0x0000003Fu)                     \
  X(SYM_COUNT_LO, 0x560u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                    \
  X(SYM_COUNT_HI, 0x564u, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                    \
  X(FE_GAIN_XQ, 0x568u, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                      \
  X(FE_GAIN_YQ, 0x56Cu, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                      \
  X(TR_PHASE, 0x570u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                        \
  X(TR_PHASE_INDEX_LO, 0x574u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)               \
  X(TR_PHASE_INDEX_HI, 0x578u, TDR_ACCESS_RO, 0u, 0x0000FFFFu)               \
  X(TR_LOCK_INDEX_LO, 0x580u, TDR_ACCESS_RO, 0u, 0xFFFFFFFFu)                \
  X(TR_LOCK_INDEX_HI, 0x584u, TDR_ACCESS_RO, 0u, 0x0000FFFFu)                \
  X(TAP_CTRL, 0x6F0u, TDR_ACCESS_W1P, 0u, 0x00000001u)                       \
  X(TAP_STATUS, 0x6F4u, TDR_ACCESS_RO, 0u, 0x00000003u)                      \
  X(CAPTURE_CTRL, 0x700u, TDR_ACCESS_W1P, 0u, 0x00000003u)                   \
  X(CAPTURE_CONFIG, 0x704u, TDR_ACCESS_RW, 0x20u, 0x00000071u)               \
  X(CAPTURE_INDEX_LO, 0x708u, TDR_ACCESS_RW, 0u, 0xFFFFFFFFu)                \
  X(CAPTURE_INDEX_HI, 0x70Cu, TDR_ACCESS_RW, 0u, 0x0000FFFFu)                \
  X(CAPTURE_STATUS, 0x710u, TDR_ACCESS_RO, 0u, 0x00000033u)

#endif /* TDR_REGS_H */
