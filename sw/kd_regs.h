#ifndef KD_REGS_H
#define KD_REGS_H

#include <stdint.h>

/* Byte offsets from the block base. Every register is 32 bits and must be written whole. */

/* CONTROL AND STATUS */
#define KD_ID                   0x0000u
#define KD_PARAM                0x0004u
#define KD_CMD                  0x0008u
#define KD_STATUS               0x000Cu
#define KD_IRQ_STATUS           0x0010u
#define KD_IRQ_MASK             0x0014u

/* STAGING, APPLIED BY CMD.COMMIT */
#define KD_MODE                 0x0100u
#define KD_CD                   0x0104u
#define KD_DESKEW               0x0108u
#define KD_IQSKEW               0x010Cu
#define KD_AGC                  0x0110u
#define KD_LOS                  0x0114u
#define KD_TIMING               0x0118u
#define KD_ADAPT                0x011Cu
#define KD_FOE                  0x0120u
#define KD_FOE_LOOP             0x0124u
#define KD_LLR                  0x0128u
#define KD_ADAPT_RATE           0x012Cu

/* MONITORS */
#define KD_CD_IN_USE            0x0200u
#define KD_CD_SCAN_RESULT       0x0204u
#define KD_FOE_INC_MON          0x0208u
#define KD_SNR_X                0x020Cu
#define KD_SNR_Y                0x0210u
#define KD_DGD                  0x0214u
#define KD_CLKCTL               0x0218u
#define KD_SF_POS               0x021Cu

/* ACQUISITION TIMES IN CLOCKS, STATE TIMES IN BITS 15:0 */
#define KD_ACQ_CD_SCAN          0x0240u
#define KD_ACQ_TIMING           0x0244u
#define KD_ACQ_CMA              0x0248u
#define KD_ACQ_FOE              0x024Cu
#define KD_ACQ_FRAME            0x0250u
#define KD_ACQ_DD               0x0254u
#define KD_ACQ_TOTAL            0x0258u
#define KD_ACQ_TIME_MASK        0x0000FFFFu

/* COUNTERS, 32-BIT SATURATING */
#define KD_SLIPS                0x0300u
#define KD_REINITS              0x0304u
#define KD_REACQS               0x0308u
#define KD_CLIPS                0x030Cu
#define KD_LOCK_LOSSES          0x0310u
#define KD_SAT_INGEST           0x0320u
#define KD_SAT_CDCOMP           0x0324u
#define KD_SAT_TIMING           0x0328u
#define KD_SAT_MIMO             0x032Cu
#define KD_SAT_ADAPT            0x0330u
#define KD_SAT_FOE              0x0334u
#define KD_SAT_CPR              0x0338u
/* 0x033C is reserved and reads 0 */

/* TAP WINDOW, i = (out_pol * 2 + in_pol) * 15 + tap */
#define KD_TAP_BASE             0x1000u
#define KD_TAP_COUNT            60u
#define KD_TAP(i)               (KD_TAP_BASE + 4u * (uint32_t)(i))
#define KD_TAP_INDEX(out_pol, in_pol, tap) (((out_pol) * 2u + (in_pol)) * 15u + (tap))

/* CAPTURE WINDOW, j = 2 * symbol + pol */
#define KD_CAPTURE_BASE         0x8000u
#define KD_CAPTURE_SYMBOLS      4096u
#define KD_CAPTURE(j)           (KD_CAPTURE_BASE + 4u * (uint32_t)(j))

/* ID */
#define KD_ID_VALUE             0x4B440001u

/* PARAM */
#define KD_PARAM_P_SHIFT        0
#define KD_PARAM_P_MASK         0x000000FFu
#define KD_PARAM_NTAP_SHIFT     8
#define KD_PARAM_NTAP_MASK      0x0000FF00u
#define KD_PARAM_LATENCY_SHIFT  16
#define KD_PARAM_LATENCY_MASK   0x00FF0000u

/* CMD, self-clearing */
#define KD_CMD_COMMIT           (1u << 0)
#define KD_CMD_REACQUIRE        (1u << 1)
#define KD_CMD_CAPTURE_START    (1u << 2)
#define KD_CMD_COUNTER_CLEAR    (1u << 3)
#define KD_CMD_CAPTURE_REARM    (1u << 4)
#define KD_CMD_TAP_LOAD         (1u << 5)

/* STATUS */
#define KD_STATUS_COMMIT_PENDING   (1u << 0)
#define KD_STATUS_STAGING_LOCKED   (1u << 1)
#define KD_STATUS_LOS              (1u << 2)
#define KD_STATUS_LOCKED           (1u << 3)
#define KD_STATUS_TIMING_LOCKED    (1u << 4)
#define KD_STATUS_CAPTURE_BUSY     (1u << 5)
#define KD_STATUS_CAPTURE_DONE     (1u << 6)
#define KD_STATUS_CAPTURE_ARMED    (1u << 7)
#define KD_STATUS_SCAN_BUSY        (1u << 8)
#define KD_STATUS_SCAN_FORCED      (1u << 9)
#define KD_STATUS_ACQUIRED         (1u << 10)
#define KD_STATUS_SEQ_STATE_SHIFT  12
#define KD_STATUS_SEQ_STATE_MASK   0x00007000u
#define KD_STATUS_RESET            0x00000080u

/* SEQ_STATE values */
#define KD_SEQ_IDLE             0u
#define KD_SEQ_CD_SCAN          1u
#define KD_SEQ_TIMING           2u
#define KD_SEQ_CMA              3u
#define KD_SEQ_FOE              4u
#define KD_SEQ_FRAME            5u
#define KD_SEQ_DD               6u
#define KD_SEQ_LOS_WAIT         7u

/* IRQ_STATUS and IRQ_MASK */
#define KD_IRQ_LOS              (1u << 0)
#define KD_IRQ_LOCK_LOST        (1u << 1)
#define KD_IRQ_LOCK_GAINED      (1u << 2)
#define KD_IRQ_REACQ            (1u << 3)
#define KD_IRQ_CAPTURE_DONE     (1u << 4)
#define KD_IRQ_SLIP             (1u << 5)
#define KD_IRQ_SAT              (1u << 6)
#define KD_IRQ_COMMIT_DONE      (1u << 7)
#define KD_IRQ_ALL              0x000000FFu

/* MODE */
#define KD_MODE_16QAM              (1u << 0)
#define KD_MODE_SEQ_ENABLE         (1u << 1)
#define KD_MODE_CD_SCAN_ENABLE     (1u << 2)
#define KD_MODE_TIMING_ENABLE      (1u << 3)
#define KD_MODE_ADAPT_ENABLE       (1u << 4)
#define KD_MODE_FOE_TRACK_ENABLE   (1u << 5)
#define KD_MODE_CPR_ENABLE         (1u << 6)
#define KD_MODE_LLR_SCALE_AUTO     (1u << 7)
#define KD_MODE_CAPTURE_AT_CPR     (1u << 8)
#define KD_MODE_DC_ENABLE          (1u << 9)
#define KD_MODE_AGC_ENABLE         (1u << 10)
#define KD_MODE_IQ_ENABLE          (1u << 11)
#define KD_MODE_MASK               0x00000FFFu
#define KD_MODE_RESET              0x00000E48u

/* CD, signed ps/nm */
#define KD_CD_VALUE_SHIFT       0
#define KD_CD_VALUE_MASK        0x0000FFFFu
#define KD_CD_RESET             0x00000000u

/* DESKEW, signed samples -8..+8, lane 0 XI, 1 XQ, 2 YI, 3 YQ */
#define KD_DESKEW_SHIFT(lane)   (8 * (lane))
#define KD_DESKEW_FIELD_MASK    0x1Fu
#define KD_DESKEW_MASK          0x1F1F1F1Fu
#define KD_DESKEW_RESET         0x00000000u

/* IQSKEW, signed 1/64 sample -32..+32, same lane order */
#define KD_IQSKEW_SHIFT(lane)   (8 * (lane))
#define KD_IQSKEW_FIELD_MASK    0x7Fu
#define KD_IQSKEW_MASK          0x7F7F7F7Fu
#define KD_IQSKEW_RESET         0x00000000u

/* AGC */
#define KD_AGC_TARGET_SHIFT     0
#define KD_AGC_TARGET_MASK      0x0000FFFFu
#define KD_AGC_SHIFT_SHIFT      16
#define KD_AGC_SHIFT_MASK       0x000F0000u
#define KD_AGC_RESET            0x000A1000u

/* LOS */
#define KD_LOS_THRESHOLD_SHIFT  0
#define KD_LOS_THRESHOLD_MASK   0x0000FFFFu
#define KD_LOS_COUNT_SHIFT      16
#define KD_LOS_COUNT_MASK       0xFFFF0000u
#define KD_LOS_RESET            0x01000040u

/* TIMING */
#define KD_TIMING_KP_SHIFT_SHIFT 0
#define KD_TIMING_KP_SHIFT_MASK  0x0000000Fu
#define KD_TIMING_KI_SHIFT_SHIFT 4
#define KD_TIMING_KI_SHIFT_MASK  0x000000F0u
#define KD_TIMING_RESET          0x00000086u /* 0x00000096 in the reduced build, P = 16 */

/* ADAPT */
#define KD_ADAPT_MU_CMA_SHIFT     0
#define KD_ADAPT_MU_CMA_MASK      0x0000000Fu
#define KD_ADAPT_MU_RDE_SHIFT     4
#define KD_ADAPT_MU_RDE_MASK      0x000000F0u
#define KD_ADAPT_MU_PILOT_SHIFT   8
#define KD_ADAPT_MU_PILOT_MASK    0x00000F00u
#define KD_ADAPT_MU_DD_SHIFT      12
#define KD_ADAPT_MU_DD_MASK       0x0000F000u
#define KD_ADAPT_LEAK_SHIFT_SHIFT 16
#define KD_ADAPT_LEAK_SHIFT_MASK  0x000F0000u
#define KD_ADAPT_COG_SHIFT_SHIFT  20
#define KD_ADAPT_COG_SHIFT_MASK   0x00F00000u
#define KD_ADAPT_FORCE_MODE_SHIFT 24
#define KD_ADAPT_FORCE_MODE_MASK  0x03000000u
#define KD_ADAPT_FORCE            (1u << 26)
#define KD_ADAPT_MU_CMA_TRACK_SHIFT 28
#define KD_ADAPT_MU_CMA_TRACK_MASK  0xF0000000u
#define KD_ADAPT_RESET            0x808F3244u

/* ADAPT_RATE, tap rate of the pilot and DD updates; RATE_SHIFT 0 gives a first-order update */
#define KD_ADAPT_RATE_SHIFT_SHIFT 0
#define KD_ADAPT_RATE_SHIFT_MASK  0x0000000Fu
#define KD_ADAPT_RATE_LEAK_SHIFT  4
#define KD_ADAPT_RATE_LEAK_MASK   0x000000F0u
#define KD_ADAPT_RATE_RESET       0x000000BDu

/* FOE, signed NCO increment per symbol */
#define KD_FOE_INC_SHIFT        0
#define KD_FOE_INC_MASK         0x00FFFFFFu
#define KD_FOE_RESET            0x00000000u

/* FOE_LOOP */
#define KD_FOE_LOOP_KP_SHIFT_SHIFT 0
#define KD_FOE_LOOP_KP_SHIFT_MASK  0x0000000Fu
#define KD_FOE_LOOP_KI_SHIFT_SHIFT 4
#define KD_FOE_LOOP_KI_SHIFT_MASK  0x000000F0u
#define KD_FOE_LOOP_RESET          0x000000EEu

/* LLR, unsigned, 1.0 = 0x0100 */
#define KD_LLR_SCALE_SHIFT      0
#define KD_LLR_SCALE_MASK       0x0000FFFFu
#define KD_LLR_RESET            0x00000100u

/* SF_POS */
#define KD_SF_POS_POS_SHIFT     0
#define KD_SF_POS_POS_MASK      0x00003FFFu
#define KD_SF_POS_VALID         (1u << 16)

/* TAP words, 12-bit signed parts */
#define KD_TAP_RE_SHIFT         0
#define KD_TAP_RE_MASK          0x00000FFFu
#define KD_TAP_IM_SHIFT         16
#define KD_TAP_IM_MASK          0x0FFF0000u

/* CAPTURE words, 13-bit signed parts */
#define KD_CAPTURE_RE_SHIFT     0
#define KD_CAPTURE_RE_MASK      0x00001FFFu
#define KD_CAPTURE_IM_SHIFT     16
#define KD_CAPTURE_IM_MASK      0x1FFF0000u

static inline int32_t kd_sign_extend(uint32_t value, unsigned bits)
{
    uint32_t sign = 1u << (bits - 1u);
    value &= (sign << 1) - 1u;
    return (int32_t)(value ^ sign) - (int32_t)sign;
}

#endif
