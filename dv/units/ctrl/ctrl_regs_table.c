/* Register table taken from the software header */

#include <string.h>
#include "msl_regs.h"

enum { KIND_RW = 0, KIND_RO = 1, KIND_WO = 2, KIND_W1C = 3, KIND_SPECIAL = 4 };

#define LIVE 0xFFFFFFFFu

struct reg_entry {
    const char *name;
    unsigned offset;
    int kind;
    unsigned reset;
    unsigned mask;
};

#define STEP(n) { "SEQ_STEP" #n, MSL_SEQ_STEP(n), KIND_RW, MSL_SEQ_STEP_RESET, 0xFFFFFFFFu }
#define SAT(k) { "MON_SAT" #k, MSL_MON_SAT(k), KIND_RO, 0, 0 }
#define SKEW(k) { "CFG_SKEW" #k, MSL_CFG_SKEW(k), KIND_RW, 0, MSL_CFG_SKEW_SKEW_MASK }
#define SKEW_STG(k) { "STG_SKEW" #k, MSL_STG(MSL_CFG_SKEW(k)), KIND_RO, 0, 0 }
#define LABEL(i) { "CFG_LABEL" #i, MSL_CFG_LABEL(i), KIND_RW, 0, 0xFFFFFFFFu }
#define LABEL_STG(i) { "STG_LABEL" #i, MSL_STG(MSL_CFG_LABEL(i)), KIND_RO, 0, 0 }

static const struct reg_entry table[] = {
    { "ID", MSL_ID, KIND_RO, MSL_ID_VALUE, 0 },
    { "BUILD", MSL_BUILD, KIND_RO, LIVE, 0 },
    { "CMD", MSL_CMD, KIND_WO, 0, 0 },
    { "COMMIT_SF", MSL_COMMIT_SF, KIND_SPECIAL, 0, 0 },
    { "COMMIT_STATUS", MSL_COMMIT_STATUS, KIND_RO, MSL_COMMIT_STATUS_CD_WRITABLE, 0 },
    { "IRQ_STATUS", MSL_IRQ_STATUS, KIND_W1C, 0, MSL_IRQ_ALL },
    { "IRQ_ENABLE", MSL_IRQ_ENABLE, KIND_RW, 0, MSL_IRQ_ALL },
    { "SF_COUNT", MSL_SF_COUNT, KIND_RO, LIVE, 0 },
    { "TIMER", MSL_TIMER, KIND_RO, LIVE, 0 },
    { "SEQ_STATUS", MSL_SEQ_STATUS, KIND_RO, LIVE, 0 },
    STEP(1), STEP(2), STEP(3), STEP(4), STEP(5), STEP(6), STEP(7), STEP(8),
    { "TIM_DELAY", MSL_TIM_DELAY, KIND_RW, 0, MSL_TIM_DELAY_MASK },
    { "TIM_PHASE", MSL_TIM_PHASE, KIND_RW, 0, MSL_TIM_PHASE_MASK },
    { "FRM_LOSS", MSL_FRM_LOSS, KIND_RW, MSL_FRM_LOSS_RESET, MSL_FRM_LOSS_MASK },
    { "CD_ADDR", MSL_CD_ADDR, KIND_RW, 0, MSL_CD_ADDR_ADDR_MASK | MSL_CD_ADDR_BANK_MASK },
    { "CD_DATA", MSL_CD_DATA, KIND_SPECIAL, 0, 0 },
    { "EQ_TAP_ADDR", MSL_EQ_TAP_ADDR, KIND_RW, 0, MSL_EQ_TAP_ADDR_MASK },
    { "EQ_TAP_DATA", MSL_EQ_TAP_DATA, KIND_RO, LIVE, 0 },
    { "MON_INTERVAL", MSL_MON_INTERVAL, KIND_RW, 0, MSL_MON_INTERVAL_MASK },
    { "TIM_STATUS", MSL_TIM_STATUS, KIND_RO, LIVE, 0 },
    { "FRQ_EST", MSL_FRQ_EST, KIND_RO, LIVE, 0 },
    { "CPR_PHASE", MSL_CPR_PHASE, KIND_RO, LIVE, 0 },
    { "FRM_STATUS", MSL_FRM_STATUS, KIND_RO, LIVE, 0 },
    SAT(0), SAT(1), SAT(2), SAT(3),
    { "MON_DROP", MSL_MON_DROP, KIND_RO, 0, 0 },
    { "MON_LOCK_LOSS", MSL_MON_LOCK_LOSS, KIND_RO, 0, 0 },
    { "MON_RELOCK", MSL_MON_RELOCK, KIND_RO, 0, 0 },
    { "MON_SLIP", MSL_MON_SLIP, KIND_RO, 0, 0 },
    { "MON_ALIGN", MSL_MON_ALIGN, KIND_RO, 0, 0 },
    { "MON_TIMEOUT", MSL_MON_TIMEOUT, KIND_RO, 0, 0 },
    { "MON_PILOT_ERR", MSL_MON_PILOT_ERR, KIND_RO, 0, 0 },
    { "MON_PILOT_CNT", MSL_MON_PILOT_CNT, KIND_RO, 0, 0 },
    { "MON_EVM_COUNT", MSL_MON_EVM_COUNT, KIND_RO, 0, 0 },
    { "MON_EVM_ERR_X_LO", MSL_MON_EVM_ERR_X_LO, KIND_RO, 0, 0 },
    { "MON_EVM_ERR_X_HI", MSL_MON_EVM_ERR_X_HI, KIND_RO, 0, 0 },
    { "MON_EVM_ERR_Y_LO", MSL_MON_EVM_ERR_Y_LO, KIND_RO, 0, 0 },
    { "MON_EVM_ERR_Y_HI", MSL_MON_EVM_ERR_Y_HI, KIND_RO, 0, 0 },
    { "MON_EVM_REF_X_LO", MSL_MON_EVM_REF_X_LO, KIND_RO, 0, 0 },
    { "MON_EVM_REF_X_HI", MSL_MON_EVM_REF_X_HI, KIND_RO, 0, 0 },
    { "MON_EVM_REF_Y_LO", MSL_MON_EVM_REF_Y_LO, KIND_RO, 0, 0 },
    { "MON_EVM_REF_Y_HI", MSL_MON_EVM_REF_Y_HI, KIND_RO, 0, 0 },
    { "MON_PEVM_NUM", MSL_MON_PEVM_NUM, KIND_RO, 0, 0 },
    { "MON_PEVM_CORR_X_LO", MSL_MON_PEVM_CORR_X_LO, KIND_RO, 0, 0 },
    { "MON_PEVM_CORR_Y_LO", MSL_MON_PEVM_CORR_Y_LO, KIND_RO, 0, 0 },
    { "MON_PEVM_CORR_HI", MSL_MON_PEVM_CORR_HI, KIND_RO, 0, 0 },
    { "MON_PEVM_POW_X_LO", MSL_MON_PEVM_POW_X_LO, KIND_RO, 0, 0 },
    { "MON_PEVM_POW_Y_LO", MSL_MON_PEVM_POW_Y_LO, KIND_RO, 0, 0 },
    { "MON_PEVM_POW_HI", MSL_MON_PEVM_POW_HI, KIND_RO, 0, 0 },
    { "CFG_MODE", MSL_CFG_MODE, KIND_RW, 0,
      MSL_CFG_MODE_FORMAT_MASK | MSL_CFG_MODE_CPR_A_MASK | MSL_CFG_MODE_CD_BANK_MASK },
    { "CFG_ING", MSL_CFG_ING, KIND_RW, MSL_CFG_ING_RESET, MSL_CFG_ING_DC_SHIFT_MASK | MSL_CFG_ING_GS_SHIFT_MASK },
    SKEW(0), SKEW(1), SKEW(2), SKEW(3),
    { "CFG_TIM", MSL_CFG_TIM, KIND_RW, MSL_CFG_TIM_RESET, MSL_CFG_TIM_KP_MASK | MSL_CFG_TIM_KI_MASK },
    { "CFG_EQ", MSL_CFG_EQ, KIND_RW, MSL_CFG_EQ_RESET,
      MSL_CFG_EQ_MU_CMA_MASK | MSL_CFG_EQ_MU_RDE_MASK | MSL_CFG_EQ_MU_DD_MASK },
    { "CFG_FRQ", MSL_CFG_FRQ, KIND_RW, MSL_CFG_FRQ_RESET,
      MSL_CFG_FRQ_KC_MASK | MSL_CFG_FRQ_KP_MASK | MSL_CFG_FRQ_KI_MASK },
    { "CFG_DMP_SCALE", MSL_CFG_DMP_SCALE, KIND_RW, 0, MSL_CFG_DMP_SCALE_MASK },
    LABEL(0), LABEL(1), LABEL(2), LABEL(3), LABEL(4), LABEL(5), LABEL(6), LABEL(7),
    LABEL(8), LABEL(9), LABEL(10), LABEL(11), LABEL(12), LABEL(13), LABEL(14), LABEL(15),
    LABEL(16), LABEL(17), LABEL(18),
    { "CFG_LABEL19", MSL_CFG_LABEL(19), KIND_RW, 0, MSL_CFG_LABEL_LAST_MASK },
    { "STG_MODE", MSL_STG(MSL_CFG_MODE), KIND_RO, 0, 0 },
    { "STG_ING", MSL_STG(MSL_CFG_ING), KIND_RO, MSL_CFG_ING_RESET, 0 },
    SKEW_STG(0), SKEW_STG(1), SKEW_STG(2), SKEW_STG(3),
    { "STG_TIM", MSL_STG(MSL_CFG_TIM), KIND_RO, MSL_CFG_TIM_RESET, 0 },
    { "STG_EQ", MSL_STG(MSL_CFG_EQ), KIND_RO, MSL_CFG_EQ_RESET, 0 },
    { "STG_FRQ", MSL_STG(MSL_CFG_FRQ), KIND_RO, MSL_CFG_FRQ_RESET, 0 },
    { "STG_DMP_SCALE", MSL_STG(MSL_CFG_DMP_SCALE), KIND_RO, 0, 0 },
    LABEL_STG(0), LABEL_STG(1), LABEL_STG(2), LABEL_STG(3), LABEL_STG(4), LABEL_STG(5),
    LABEL_STG(6), LABEL_STG(7), LABEL_STG(8), LABEL_STG(9), LABEL_STG(10), LABEL_STG(11),
    LABEL_STG(12), LABEL_STG(13), LABEL_STG(14), LABEL_STG(15), LABEL_STG(16), LABEL_STG(17),
    LABEL_STG(18), LABEL_STG(19),
};

#define ENTRIES ((int)(sizeof(table) / sizeof(table[0])))

/* Named constants the testbench needs */
struct named_value {
    const char *name;
    unsigned value;
};

static const struct named_value constants[] = {
    { "CMD_START", MSL_CMD_START },
    { "CMD_STOP", MSL_CMD_STOP },
    { "CMD_APPLY_NOW", MSL_CMD_APPLY_NOW },
    { "CMD_CANCEL", MSL_CMD_CANCEL },
    { "CMD_TIM_LOAD", MSL_CMD_TIM_LOAD },
    { "CMD_EQ_SNAP", MSL_CMD_EQ_SNAP },
    { "CMD_CNT_CLEAR", MSL_CMD_CNT_CLEAR },
    { "STATUS_PENDING", MSL_COMMIT_STATUS_PENDING },
    { "STATUS_STAGED", MSL_COMMIT_STATUS_STAGED },
    { "STATUS_TRAVEL", MSL_COMMIT_STATUS_TRAVEL },
    { "STATUS_CD_WRITABLE", MSL_COMMIT_STATUS_CD_WRITABLE },
    { "STATUS_FIRST_LOCK", MSL_COMMIT_STATUS_FIRST_LOCK },
    { "STATUS_REFUSE_SHIFT", MSL_COMMIT_STATUS_REFUSE_SHIFT },
    { "IRQ_COMMIT_DONE", MSL_IRQ_COMMIT_DONE },
    { "IRQ_COMMIT_REFUSED", MSL_IRQ_COMMIT_REFUSED },
    { "IRQ_COMMIT_CANCELLED", MSL_IRQ_COMMIT_CANCELLED },
    { "IRQ_LOCKED", MSL_IRQ_LOCKED },
    { "IRQ_LOCK_LOST", MSL_IRQ_LOCK_LOST },
    { "IRQ_TIMEOUT", MSL_IRQ_TIMEOUT },
    { "IRQ_SLIP", MSL_IRQ_SLIP },
    { "IRQ_ALIGN_STEP", MSL_IRQ_ALIGN_STEP },
    { "IRQ_CD_WRITABLE", MSL_IRQ_CD_WRITABLE },
    { "IRQ_EVM_READY", MSL_IRQ_EVM_READY },
    { "IRQ_DROP", MSL_IRQ_DROP },
    { "IRQ_ADC_SAT", MSL_IRQ_ADC_SAT },
    { "CD_BANK_SHIFT", MSL_CD_ADDR_BANK_SHIFT },
    { "CFG_MODE_BANK_SHIFT", MSL_CFG_MODE_CD_BANK_SHIFT },
    { "CFG_MODE_A_SHIFT", MSL_CFG_MODE_CPR_A_SHIFT },
    { "STEP_LOCKED", MSL_STEP_LOCKED },
    { "CFG_TIM_RESET", MSL_CFG_TIM_RESET },
};

#define CONSTANTS ((int)(sizeof(constants) / sizeof(constants[0])))

#ifdef __cplusplus
extern "C" {
#endif

int msl_hdr_entries(void) { return ENTRIES; }

const char *msl_hdr_name(int i) { return table[i].name; }

int msl_hdr_offset(int i) { return (int)table[i].offset; }

int msl_hdr_kind(int i) { return table[i].kind; }

int msl_hdr_reset(int i) { return (int)table[i].reset; }

int msl_hdr_mask(int i) { return (int)table[i].mask; }

/* Offset of a register by name, -1 when the header has no such name */
int msl_hdr_addr(const char *name)
{
    for (int i = 0; i < ENTRIES; i++)
        if (strcmp(table[i].name, name) == 0) return (int)table[i].offset;
    return -1;
}

/* Named constant by name, -1 when unknown */
int msl_hdr_const(const char *name)
{
    for (int i = 0; i < CONSTANTS; i++)
        if (strcmp(constants[i].name, name) == 0) return (int)constants[i].value;
    return -1;
}

#ifdef __cplusplus
}
#endif
