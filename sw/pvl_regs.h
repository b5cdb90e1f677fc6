/* Pamplona-VLC register map */
#ifndef PVL_REGS_H
#define PVL_REGS_H

#include <stdint.h>

/* Control and status */
#define PVL_ID                      0x000u
#define PVL_BUILD                   0x004u
#define PVL_CTRL                    0x008u
#define PVL_STATUS                  0x00Cu
#define PVL_IRQ_STATUS              0x010u
#define PVL_IRQ_ENABLE              0x014u
#define PVL_VERSION                 0x018u
#define PVL_CNT_FRAMES              0x020u
#define PVL_CNT_HDR_ERR             0x024u
#define PVL_CNT_LLR_DROP            0x028u
#define PVL_CNT_RPT_DROP            0x02Cu
#define PVL_CNT_FALSE               0x030u
#define PVL_CNT_REJECT              0x034u
#define PVL_CNT_NO_STATS            0x038u
#define PVL_SAT_TOTAL               0x03Cu
#define PVL_SAT_FRAME               0x040u
#define PVL_SLIPS                   0x044u
#define PVL_INSERTS                 0x048u
#define PVL_GAIN_NOW                0x04Cu
#define PVL_BACKGROUND              0x050u
#define PVL_AMBIENT                 0x054u
#define PVL_SCO_RATE                0x058u
#define PVL_FINE_OFFSET             0x05Cu
#define PVL_STAMP_LO                0x060u
#define PVL_STAMP_HI                0x064u
#define PVL_CNT_CAND_DROP           0x068u

/* Shadowed configuration */
#define PVL_ADC_OFFSET              0x100u
#define PVL_GAIN_TIMING             0x104u
#define PVL_AGC_CTRL                0x108u
#define PVL_AGC_TARGET              0x10Cu
#define PVL_AGC_LIMITS              0x110u
#define PVL_DET_THRESH              0x114u
#define PVL_XCORR_THRESH            0x118u
#define PVL_LUT_CTRL                0x11Cu
#define PVL_LUT_BIAS                0x120u
#define PVL_FINE_REF                0x124u
#define PVL_BACKOFF                 0x128u
#define PVL_SCO_GAINS               0x12Cu
#define PVL_CHEST_CTRL              0x130u
#define PVL_CLIP_LEVELS             0x134u
#define PVL_BIAS                    0x138u
#define PVL_LLR_SCALE               0x13Cu
#define PVL_TABLE_BANK              0x140u
#define PVL_EQ_CTRL                 0x144u

/* Windows */
#define PVL_TIA_GAIN(code)          (0x200u + 4u * (code))
#define PVL_TIA_ENTRIES             64u
#define PVL_CAL_PHASE(point)        (0x300u + 4u * (point))
#define PVL_CAL_ENTRIES             64u
#define PVL_LUT_ENTRY(index)        (0x4000u + 4u * (index))
#define PVL_LUT_ENTRIES             1024u
#define PVL_TABLE_WORD(word)        (0x8000u + 4u * (word))
#define PVL_TABLE_WORDS             256u
#define PVL_TABLE_ENTRY_MAX         10u

/* Reset values */
#define PVL_ID_VALUE                0x50564C01u
#define PVL_VERSION_VALUE           0x00000100u
#define PVL_GAIN_TIMING_RESET       0x00002010u
#define PVL_AGC_TARGET_RESET        0x00000800u
#define PVL_AGC_LIMITS_RESET        0x00103F00u
#define PVL_DET_THRESH_RESET        0x40008000u
#define PVL_XCORR_THRESH_RESET_DCO  0x00004000u
#define PVL_XCORR_THRESH_RESET_ACO  0x00001800u
#define PVL_LUT_BIAS_RESET          0x00008000u
#define PVL_FINE_REF_RESET          0x00000800u
#define PVL_BACKOFF_RESET           0x00000008u
#define PVL_SCO_GAINS_RESET         0x00400400u
#define PVL_CHEST_CTRL_RESET        0x00000002u
#define PVL_CLIP_LEVELS_RESET       0x7FFF8000u
#define PVL_LLR_SCALE_RESET         0x00000100u
#define PVL_EQ_CTRL_RESET           0x00002002u
#define PVL_TIA_GAIN_RESET          0x00004000u

/* Fields as shift and mask */
#define PVL_BUILD_ACO_SHIFT         0
#define PVL_BUILD_ACO_MASK          0x00000001u
#define PVL_BUILD_L_FIX_SHIFT       16
#define PVL_BUILD_L_FIX_MASK        0xFFFF0000u

#define PVL_VERSION_MINOR_SHIFT     0
#define PVL_VERSION_MINOR_MASK      0x000000FFu
#define PVL_VERSION_MAJOR_SHIFT     8
#define PVL_VERSION_MAJOR_MASK      0x0000FF00u

#define PVL_CTRL_ENABLE_SHIFT       0
#define PVL_CTRL_ENABLE_MASK        0x00000001u
#define PVL_CTRL_SOFT_RESET_SHIFT   1
#define PVL_CTRL_SOFT_RESET_MASK    0x00000002u
#define PVL_CTRL_COMMIT_SHIFT       2
#define PVL_CTRL_COMMIT_MASK        0x00000004u

#define PVL_STATUS_COMMIT_PENDING_SHIFT 0
#define PVL_STATUS_COMMIT_PENDING_MASK  0x00000001u
#define PVL_STATUS_EPOCH_SHIFT          1
#define PVL_STATUS_EPOCH_MASK           0x00000002u
#define PVL_STATUS_FRAME_ACTIVE_SHIFT   2
#define PVL_STATUS_FRAME_ACTIVE_MASK    0x00000004u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define PVL_IRQ_FRAME_DONE          0x00000001u
#define PVL_IRQ_HDR_ERR             0x00000002u
#define PVL_IRQ_LLR_DROP            0x00000004u
#define PVL_IRQ_RPT_DROP            0x00000008u
#define PVL_IRQ_FALSE_ALARM         0x00000010u
#define PVL_IRQ_COMMIT_DONE         0x00000020u
#define PVL_IRQ_REJECT              0x00000040u
#define PVL_IRQ_NO_STATS            0x00000080u
#define PVL_IRQ_CAND_DROP           0x00000100u
#define PVL_IRQ_ALL                 0x000001FFu

#define PVL_ADC_OFFSET_SHIFT        0
#define PVL_ADC_OFFSET_MASK         0x00000FFFu

#define PVL_GAIN_DELAY_SHIFT        0
#define PVL_GAIN_DELAY_MASK         0x000000FFu
#define PVL_SETTLE_SHIFT            8
#define PVL_SETTLE_MASK             0x0000FF00u

#define PVL_AGC_EN_SHIFT            0
#define PVL_AGC_EN_MASK             0x00000001u
#define PVL_MANUAL_CODE_SHIFT       8
#define PVL_MANUAL_CODE_MASK        0x00003F00u

#define PVL_AGC_TARGET_SHIFT        0
#define PVL_AGC_TARGET_MASK         0x0000FFFFu

#define PVL_MIN_CODE_SHIFT          0
#define PVL_MIN_CODE_MASK           0x0000003Fu
#define PVL_MAX_CODE_SHIFT          8
#define PVL_MAX_CODE_MASK           0x00003F00u
#define PVL_SAT_LIMIT_SHIFT         16
#define PVL_SAT_LIMIT_MASK          0xFFFF0000u

#define PVL_DET_TRIGGER_SHIFT       0
#define PVL_DET_TRIGGER_MASK        0x0000FFFFu
#define PVL_DET_RELEASE_SHIFT       16
#define PVL_DET_RELEASE_MASK        0xFFFF0000u

#define PVL_XCORR_PEAK_SHIFT        0
#define PVL_XCORR_PEAK_MASK         0x0000FFFFu

#define PVL_LUT_EN_SHIFT            0
#define PVL_LUT_EN_MASK             0x00000001u
#define PVL_LUT_BANK_SHIFT          1
#define PVL_LUT_BANK_MASK           0x00000002u

#define PVL_LUT_BIAS_SHIFT          0
#define PVL_LUT_BIAS_MASK           0x0000FFFFu

#define PVL_FINE_REF_SHIFT          0
#define PVL_FINE_REF_MASK           0x0000FFFFu

#define PVL_BACKOFF_SHIFT           0
#define PVL_BACKOFF_MASK            0x0000003Fu

#define PVL_SCO_KP_SHIFT            0
#define PVL_SCO_KP_MASK             0x0000FFFFu
#define PVL_SCO_KI_SHIFT            16
#define PVL_SCO_KI_MASK             0xFFFF0000u

#define PVL_SMOOTH_SHIFT            0
#define PVL_SMOOTH_MASK             0x00000007u
#define PVL_CAL_EN_SHIFT            8
#define PVL_CAL_EN_MASK             0x00000100u

/* Both rails in LUT output units; the ACO build does not use the lower rail */
#define PVL_CLIP_LOW_SHIFT          0
#define PVL_CLIP_LOW_MASK           0x0000FFFFu
#define PVL_CLIP_HIGH_SHIFT         16
#define PVL_CLIP_HIGH_MASK          0xFFFF0000u

#define PVL_BIAS_LEVEL_SHIFT        0
#define PVL_BIAS_LEVEL_MASK         0x0000FFFFu

#define PVL_LLR_SCALE_SHIFT         0
#define PVL_LLR_SCALE_MASK          0x0000FFFFu

#define PVL_TABLE_BANK_SHIFT        0
#define PVL_TABLE_BANK_MASK         0x00000001u

#define PVL_MMSE_EN_SHIFT           0
#define PVL_MMSE_EN_MASK            0x00000001u
#define PVL_SCO_EN_SHIFT            1
#define PVL_SCO_EN_MASK             0x00000002u
#define PVL_TRACK_DEPTH_SHIFT       8
#define PVL_TRACK_DEPTH_MASK        0x00003F00u

#define PVL_TIA_GAIN_SHIFT          0
#define PVL_TIA_GAIN_MASK           0x0000FFFFu

/* Signed phase, 2^16 per turn */
#define PVL_CAL_PHASE_SHIFT         0
#define PVL_CAL_PHASE_MASK          0x0000FFFFu

#define PVL_LUT_VALUE_SHIFT         0
#define PVL_LUT_VALUE_MASK          0x0000FFFFu
#define PVL_LUT_SLOPE_SHIFT         16
#define PVL_LUT_SLOPE_MASK          0xFFFF0000u

/* Loading-table entry e of a word, 4 bits each */
#define PVL_TABLE_ENTRY_SHIFT(e)    (4u * (e))
#define PVL_TABLE_ENTRY_MASK(e)     (0xFu << (4u * (e)))

/* Report status, beat 0 bits 15:0 */
#define PVL_RPT_HDR_OK              0x0001u
#define PVL_RPT_CRC_ERR             0x0002u
#define PVL_RPT_FIELD_ERR           0x0004u
#define PVL_RPT_LLR_DROP            0x0008u
#define PVL_RPT_ABORTED             0x0010u
#define PVL_RPT_NO_STATS            0x0020u
#define PVL_RPT_HDR_TIMEOUT         0x0040u

/* Report fit rate, beat 0 bits 31:16, signed, 2^-27 samples per sample */
#define PVL_RPT_FIT_RATE_SHIFT      16
#define PVL_RPT_FIT_RATE_MASK       0xFFFF0000u

/* Header deadline after the training boundary B, raw samples */
#define PVL_HDR_DEADLINE            9216u

/* Field helpers */
#define PVL_FIELD_GET(value, name)  (((value) & name##_MASK) >> name##_SHIFT)
#define PVL_FIELD_SET(value, name)  (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

#endif
