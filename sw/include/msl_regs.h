/* Marsala-DSP register map */

#ifndef MSL_REGS_H
#define MSL_REGS_H

#include <stdint.h>

/* General */
#define MSL_ID                    0x000u
#define MSL_ID_VALUE              0x4D534C01u
#define MSL_BUILD                 0x004u
#define MSL_CMD                   0x008u
#define MSL_COMMIT_SF             0x00Cu
#define MSL_COMMIT_STATUS         0x010u
#define MSL_IRQ_STATUS            0x014u
#define MSL_IRQ_ENABLE            0x018u
#define MSL_SF_COUNT              0x01Cu
#define MSL_TIMER                 0x020u
#define MSL_SEQ_STATUS            0x024u

/* Sequencer steps, n = 1 to 8 */
#define MSL_SEQ_STEP(n)           (0x040u + 4u * ((n) - 1u))
#define MSL_SEQ_STEP_RESET        0xFFFF0100u
#define MSL_STEP_IDLE             0u
#define MSL_STEP_CD               1u
#define MSL_STEP_TIM              2u
#define MSL_STEP_CMA              3u
#define MSL_STEP_RDE              4u
#define MSL_STEP_FRQ              5u
#define MSL_STEP_FRAME            6u
#define MSL_STEP_ALIGN            7u
#define MSL_STEP_TRACK            8u
#define MSL_STEP_LOCKED           9u

/* Direct registers */
#define MSL_TIM_DELAY             0x060u
#define MSL_TIM_PHASE             0x064u
#define MSL_FRM_LOSS              0x068u
#define MSL_FRM_LOSS_RESET        4u
#define MSL_CD_ADDR               0x06Cu
#define MSL_CD_DATA               0x070u
#define MSL_EQ_TAP_ADDR           0x074u
#define MSL_EQ_TAP_DATA           0x078u
#define MSL_MON_INTERVAL          0x07Cu

/* Live readback */
#define MSL_TIM_STATUS            0x080u
#define MSL_FRQ_EST               0x084u
#define MSL_CPR_PHASE             0x088u
#define MSL_FRM_STATUS            0x08Cu

/* Monitor counters */
#define MSL_MON_SAT(k)            (0x090u + 4u * (k))
#define MSL_MON_DROP              0x0A0u
#define MSL_MON_LOCK_LOSS         0x0A4u
#define MSL_MON_RELOCK            0x0A8u
#define MSL_MON_SLIP              0x0ACu
#define MSL_MON_ALIGN             0x0B0u
#define MSL_MON_TIMEOUT           0x0B4u
#define MSL_MON_PILOT_ERR         0x0B8u
#define MSL_MON_PILOT_CNT         0x0BCu
#define MSL_MON_EVM_COUNT         0x0C0u
#define MSL_MON_EVM_ERR_X_LO      0x0C4u
#define MSL_MON_EVM_ERR_X_HI      0x0C8u
#define MSL_MON_EVM_ERR_Y_LO      0x0CCu
#define MSL_MON_EVM_ERR_Y_HI      0x0D0u
#define MSL_MON_EVM_REF_X_LO      0x0D4u
#define MSL_MON_EVM_REF_X_HI      0x0D8u
#define MSL_MON_EVM_REF_Y_LO      0x0DCu
#define MSL_MON_EVM_REF_Y_HI      0x0E0u
#define MSL_MON_PEVM_NUM          0x0E4u
#define MSL_MON_PEVM_CORR_X_LO    0x0E8u
#define MSL_MON_PEVM_CORR_Y_LO    0x0ECu
#define MSL_MON_PEVM_CORR_HI      0x0F0u
#define MSL_MON_PEVM_POW_X_LO     0x0F4u
#define MSL_MON_PEVM_POW_Y_LO     0x0F8u
#define MSL_MON_PEVM_POW_HI       0x0FCu

/* Shadow settings and their staging copies */
#define MSL_CFG_MODE              0x100u
#define MSL_CFG_ING               0x104u
#define MSL_CFG_SKEW(k)           (0x108u + 4u * (k))
#define MSL_CFG_TIM               0x118u
#define MSL_CFG_EQ                0x11Cu
#define MSL_CFG_FRQ               0x120u
#define MSL_CFG_FRQ_RESET         0x00030106u
#define MSL_CFG_ING_RESET         0x00000808u
#define MSL_CFG_TIM_RESET         0x00000002u
#define MSL_CFG_EQ_RESET          0x00080907u
#define MSL_CFG_DMP_SCALE         0x124u
#define MSL_CFG_LABEL(i)          (0x140u + 4u * (i))
#define MSL_CFG_LABEL_WORDS       20u
#define MSL_LABEL_BITS            616u
#define MSL_STG_OFFSET            0x100u
#define MSL_STG(cfg)              ((cfg) + MSL_STG_OFFSET)

/* Field helpers */
#define MSL_FIELD_GET(v, f)       (((v) & f##_MASK) >> f##_SHIFT)
#define MSL_FIELD_SET(v, f)       (((uint32_t)(v) << f##_SHIFT) & f##_MASK)

/* BUILD */
#define MSL_BUILD_P_SHIFT                 0
#define MSL_BUILD_P_MASK                  0x000000FFu
#define MSL_BUILD_EQ_TAPS_SHIFT           8
#define MSL_BUILD_EQ_TAPS_MASK            0x00000F00u
#define MSL_BUILD_CPR_W_SHIFT             12
#define MSL_BUILD_CPR_W_MASK              0x0000F000u
#define MSL_BUILD_FMT_SUPPORT_SHIFT       16
#define MSL_BUILD_FMT_SUPPORT_MASK        0x000F0000u

/* CMD */
#define MSL_CMD_START             (1u << 0)
#define MSL_CMD_STOP              (1u << 1)
#define MSL_CMD_APPLY_NOW         (1u << 2)
#define MSL_CMD_CANCEL            (1u << 3)
#define MSL_CMD_TIM_LOAD          (1u << 4)
#define MSL_CMD_EQ_SNAP           (1u << 5)
#define MSL_CMD_CNT_CLEAR         (1u << 6)

/* COMMIT_STATUS */
#define MSL_COMMIT_STATUS_PENDING         (1u << 0)
#define MSL_COMMIT_STATUS_STAGED          (1u << 1)
#define MSL_COMMIT_STATUS_TRAVEL          (1u << 2)
#define MSL_COMMIT_STATUS_CD_WRITABLE     (1u << 3)
#define MSL_COMMIT_STATUS_FIRST_LOCK      (1u << 4)
#define MSL_COMMIT_STATUS_EPOCH           (1u << 5)
#define MSL_COMMIT_STATUS_CD_ACTIVE       (1u << 6)
#define MSL_COMMIT_STATUS_REFUSE_SHIFT    8
#define MSL_COMMIT_STATUS_REFUSE_MASK     0x00000700u
#define MSL_REFUSE_NO_LOCK        1u
#define MSL_REFUSE_BUSY           2u
#define MSL_REFUSE_RANGE          3u
#define MSL_REFUSE_LATE           4u
#define MSL_REFUSE_LOSS           5u

/* IRQ_STATUS and IRQ_ENABLE */
#define MSL_IRQ_COMMIT_DONE       (1u << 0)
#define MSL_IRQ_COMMIT_REFUSED    (1u << 1)
#define MSL_IRQ_COMMIT_CANCELLED  (1u << 2)
#define MSL_IRQ_LOCKED            (1u << 3)
#define MSL_IRQ_LOCK_LOST         (1u << 4)
#define MSL_IRQ_TIMEOUT           (1u << 5)
#define MSL_IRQ_SLIP              (1u << 6)
#define MSL_IRQ_ALIGN_STEP        (1u << 7)
#define MSL_IRQ_CD_WRITABLE       (1u << 8)
#define MSL_IRQ_EVM_READY         (1u << 9)
#define MSL_IRQ_DROP              (1u << 10)
#define MSL_IRQ_ADC_SAT           (1u << 11)
#define MSL_IRQ_ALL               0x00000FFFu

/* TIMER */
#define MSL_TIMER_BIDX_SHIFT              0
#define MSL_TIMER_BIDX_MASK               0x000000FFu
#define MSL_TIMER_ALIGNED                 (1u << 8)

/* SEQ_STATUS */
#define MSL_SEQ_STATUS_STEP_SHIFT         0
#define MSL_SEQ_STATUS_STEP_MASK          0x0000000Fu
#define MSL_SEQ_STATUS_EQ_MODE_SHIFT      4
#define MSL_SEQ_STATUS_EQ_MODE_MASK       0x00000030u
#define MSL_SEQ_STATUS_FRQ_MODE_SHIFT     6
#define MSL_SEQ_STATUS_FRQ_MODE_MASK      0x000000C0u
#define MSL_SEQ_STATUS_TIM_LOOP_EN        (1u << 8)
#define MSL_SEQ_STATUS_FRM_SEARCH         (1u << 9)
#define MSL_SEQ_STATUS_EQ_SWAP            (1u << 10)
#define MSL_SEQ_STATUS_LLR_EN             (1u << 11)
#define MSL_SEQ_STATUS_STEP_CYCLES_SHIFT  16
#define MSL_SEQ_STATUS_STEP_CYCLES_MASK   0xFFFF0000u

/* SEQ_STEPn */
#define MSL_SEQ_STEP_DWELL_SHIFT          0
#define MSL_SEQ_STEP_DWELL_MASK           0x0000FFFFu
#define MSL_SEQ_STEP_TIMEOUT_SHIFT        16
#define MSL_SEQ_STEP_TIMEOUT_MASK         0xFFFF0000u

/* Direct registers, masks cover the large build */
#define MSL_TIM_DELAY_MASK                0x000003FFu
#define MSL_TIM_PHASE_MASK                0x0000FFFFu
#define MSL_FRM_LOSS_MASK                 0x0000000Fu
#define MSL_CD_ADDR_ADDR_SHIFT            0
#define MSL_CD_ADDR_ADDR_MASK             0x000001FFu
#define MSL_CD_ADDR_BANK_SHIFT            16
#define MSL_CD_ADDR_BANK_MASK             0x00010000u
#define MSL_EQ_TAP_ADDR_MASK              0x0000003Fu
#define MSL_MON_INTERVAL_MASK             0x00FFFFFFu
#define MSL_MON_EVM_HI_MASK               0x0000FFFFu

/* MON_PEVM_CORR_HI and MON_PEVM_POW_HI, bits 47:32 of each sum */
#define MSL_MON_PEVM_HI_X_SHIFT           0
#define MSL_MON_PEVM_HI_X_MASK            0x0000FFFFu
#define MSL_MON_PEVM_HI_Y_SHIFT           16
#define MSL_MON_PEVM_HI_Y_MASK            0xFFFF0000u

/* Payload energy over pilot energy of format f, as a fraction */
#define MSL_PEVM_RATIO_NUM(f)             ((f) == 0u ? 1u : (f) == 1u ? 5u : (f) == 2u ? 10u : 21u)
#define MSL_PEVM_RATIO_DEN(f)             ((f) == 0u ? 1u : (f) == 1u ? 9u : (f) == 2u ? 9u : 25u)

/* FRM_STATUS */
#define MSL_FRM_STATUS_LOCKED             (1u << 0)
#define MSL_FRM_STATUS_OFFSET_SHIFT       8
#define MSL_FRM_STATUS_OFFSET_MASK        0x0000FF00u
#define MSL_FRM_STATUS_SWAP               (1u << 16)
#define MSL_FRM_STATUS_BIDX_SHIFT         24
#define MSL_FRM_STATUS_BIDX_MASK          0xFF000000u

/* CPR_PHASE */
#define MSL_CPR_PHASE_X_SHIFT             0
#define MSL_CPR_PHASE_X_MASK              0x0000FFFFu
#define MSL_CPR_PHASE_Y_SHIFT             16
#define MSL_CPR_PHASE_Y_MASK              0xFFFF0000u

/* CFG_MODE */
#define MSL_CFG_MODE_FORMAT_SHIFT         0
#define MSL_CFG_MODE_FORMAT_MASK          0x00000003u
#define MSL_CFG_MODE_CPR_A_SHIFT          4
#define MSL_CFG_MODE_CPR_A_MASK           0x00000070u
#define MSL_CFG_MODE_CD_BANK_SHIFT        8
#define MSL_CFG_MODE_CD_BANK_MASK         0x00000100u
#define MSL_FORMAT_QPSK                   0u
#define MSL_FORMAT_QAM16                  1u
#define MSL_FORMAT_QAM32                  2u
#define MSL_FORMAT_QAM64                  3u

/* CFG_ING */
#define MSL_CFG_ING_DC_SHIFT_SHIFT        0
#define MSL_CFG_ING_DC_SHIFT_MASK         0x0000000Fu
#define MSL_CFG_ING_GS_SHIFT_SHIFT        8
#define MSL_CFG_ING_GS_SHIFT_MASK         0x00000F00u

/* CFG_SKEWk */
#define MSL_CFG_SKEW_SKEW_SHIFT           0
#define MSL_CFG_SKEW_SKEW_MASK            0x000003FFu

/* CFG_TIM */
#define MSL_CFG_TIM_KP_SHIFT              0
#define MSL_CFG_TIM_KP_MASK               0x0000001Fu
#define MSL_CFG_TIM_KI_SHIFT              8
#define MSL_CFG_TIM_KI_MASK               0x00001F00u

/* CFG_EQ */
#define MSL_CFG_EQ_MU_CMA_SHIFT           0
#define MSL_CFG_EQ_MU_CMA_MASK            0x0000000Fu
#define MSL_CFG_EQ_MU_RDE_SHIFT           8
#define MSL_CFG_EQ_MU_RDE_MASK            0x00000F00u
#define MSL_CFG_EQ_MU_DD_SHIFT            16
#define MSL_CFG_EQ_MU_DD_MASK             0x000F0000u

/* CFG_FRQ */
#define MSL_CFG_FRQ_KC_SHIFT              0
#define MSL_CFG_FRQ_KC_MASK               0x0000001Fu
#define MSL_CFG_FRQ_KP_SHIFT              8
#define MSL_CFG_FRQ_KP_MASK               0x00001F00u
#define MSL_CFG_FRQ_KI_SHIFT              16
#define MSL_CFG_FRQ_KI_MASK               0x001F0000u

/* CFG_DMP_SCALE, format f at 8f */
#define MSL_CFG_DMP_SCALE_SHIFT(f)        (8 * (f))
#define MSL_CFG_DMP_SCALE_FIELD_MASK      0x3Fu
#define MSL_CFG_DMP_SCALE_MASK            0x3F3F3F3Fu

/* CFG_LABELi, word 19 holds bits 608 to 615 */
#define MSL_CFG_LABEL_LAST_MASK           0x000000FFu

/* Sign-extend bits 47:32 of a pilot correlation sum onto its low word */
static inline int64_t msl_pevm_corr(uint32_t lo, uint32_t hi16)
{
    uint64_t raw = ((uint64_t)(hi16 & 0xFFFFu) << 32) | lo;
    return (int64_t)(raw << 16) >> 16;
}

/* Write bit j of the label table into an image of the 20 label words */
static inline void msl_label_set_bit(uint32_t *words, unsigned j, unsigned bit)
{
    words[j / 32u] = (words[j / 32u] & ~(1u << (j % 32u))) | ((bit & 1u) << (j % 32u));
}

#endif
