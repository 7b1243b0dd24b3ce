/* Top-level register map helpers */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "msl_channel.h"
#include "msl_regs.h"

/* Access kinds as the register map gives them */
enum { MAP_RW = 0, MAP_RO = 1, MAP_W1C = 2, MAP_COMMAND = 3 };

/* Reset value of a register that follows the design state */
#define MAP_LIVE 0xFFFFFFFFu

typedef struct {
  const char *name;
  unsigned offset;
  int kind;
  unsigned reset;
  unsigned mask;
  int shadow;
} map_entry_t;

#define MAP_STEP(n) {"SEQ_STEP" #n, MSL_SEQ_STEP(n), MAP_RW, MSL_SEQ_STEP_RESET, 0xFFFFFFFFu, 0}
#define MAP_SAT(k) {"MON_SAT" #k, MSL_MON_SAT(k), MAP_RO, 0, 0, 0}
#define MAP_SKEW(k) {"CFG_SKEW" #k, MSL_CFG_SKEW(k), MAP_RW, 0, MSL_CFG_SKEW_SKEW_MASK, 1}
#define MAP_LABEL(i) {"CFG_LABEL" #i, MSL_CFG_LABEL(i), MAP_RW, 0, 0xFFFFFFFFu, 1}

static const map_entry_t map[] = {
    {"ID", MSL_ID, MAP_RO, MSL_ID_VALUE, 0, 0},
    {"BUILD", MSL_BUILD, MAP_RO, MAP_LIVE, 0, 0},
    {"CMD", MSL_CMD, MAP_COMMAND, 0, 0, 0},
    {"COMMIT_SF", MSL_COMMIT_SF, MAP_COMMAND, 0, 0, 0},
    {"COMMIT_STATUS", MSL_COMMIT_STATUS, MAP_RO, MAP_LIVE, 0, 0},
    {"IRQ_STATUS", MSL_IRQ_STATUS, MAP_W1C, MAP_LIVE, MSL_IRQ_ALL, 0},
    {"IRQ_ENABLE", MSL_IRQ_ENABLE, MAP_RW, 0, MSL_IRQ_ALL, 0},
    {"SF_COUNT", MSL_SF_COUNT, MAP_RO, MAP_LIVE, 0, 0},
    {"TIMER", MSL_TIMER, MAP_RO, MAP_LIVE, 0, 0},
    {"SEQ_STATUS", MSL_SEQ_STATUS, MAP_RO, MAP_LIVE, 0, 0},
    MAP_STEP(1), MAP_STEP(2), MAP_STEP(3), MAP_STEP(4),
    MAP_STEP(5), MAP_STEP(6), MAP_STEP(7), MAP_STEP(8),
    {"TIM_DELAY", MSL_TIM_DELAY, MAP_RW, 0, MSL_TIM_DELAY_MASK, 0},
    {"TIM_PHASE", MSL_TIM_PHASE, MAP_RW, 0, MSL_TIM_PHASE_MASK, 0},
    {"FRM_LOSS", MSL_FRM_LOSS, MAP_RW, MSL_FRM_LOSS_RESET, MSL_FRM_LOSS_MASK, 0},
    {"CD_ADDR", MSL_CD_ADDR, MAP_RW, 0, MSL_CD_ADDR_ADDR_MASK | MSL_CD_ADDR_BANK_MASK, 0},
    {"CD_DATA", MSL_CD_DATA, MAP_COMMAND, 0, 0, 0},
    {"EQ_TAP_ADDR", MSL_EQ_TAP_ADDR, MAP_RW, 0, MSL_EQ_TAP_ADDR_MASK, 0},
    {"EQ_TAP_DATA", MSL_EQ_TAP_DATA, MAP_RO, MAP_LIVE, 0, 0},
    {"MON_INTERVAL", MSL_MON_INTERVAL, MAP_RW, 0, MSL_MON_INTERVAL_MASK, 0},
    {"TIM_STATUS", MSL_TIM_STATUS, MAP_RO, MAP_LIVE, 0, 0},
    {"FRQ_EST", MSL_FRQ_EST, MAP_RO, MAP_LIVE, 0, 0},
    {"CPR_PHASE", MSL_CPR_PHASE, MAP_RO, MAP_LIVE, 0, 0},
    {"FRM_STATUS", MSL_FRM_STATUS, MAP_RO, MAP_LIVE, 0, 0},
    MAP_SAT(0), MAP_SAT(1), MAP_SAT(2), MAP_SAT(3),
    {"MON_DROP", MSL_MON_DROP, MAP_RO, 0, 0, 0},
    {"MON_LOCK_LOSS", MSL_MON_LOCK_LOSS, MAP_RO, 0, 0, 0},
    {"MON_RELOCK", MSL_MON_RELOCK, MAP_RO, 0, 0, 0},
    {"MON_SLIP", MSL_MON_SLIP, MAP_RO, 0, 0, 0},
    {"MON_ALIGN", MSL_MON_ALIGN, MAP_RO, 0, 0, 0},
    {"MON_TIMEOUT", MSL_MON_TIMEOUT, MAP_RO, 0, 0, 0},
    {"MON_PILOT_ERR", MSL_MON_PILOT_ERR, MAP_RO, MAP_LIVE, 0, 0},
    {"MON_PILOT_CNT", MSL_MON_PILOT_CNT, MAP_RO, MAP_LIVE, 0, 0},
    {"MON_EVM_COUNT", MSL_MON_EVM_COUNT, MAP_RO, 0, 0, 0},
    {"MON_EVM_ERR_X_LO", MSL_MON_EVM_ERR_X_LO, MAP_RO, 0, 0, 0},
    {"MON_EVM_ERR_X_HI", MSL_MON_EVM_ERR_X_HI, MAP_RO, 0, 0, 0},
    {"MON_EVM_ERR_Y_LO", MSL_MON_EVM_ERR_Y_LO, MAP_RO, 0, 0, 0},
    {"MON_EVM_ERR_Y_HI", MSL_MON_EVM_ERR_Y_HI, MAP_RO, 0, 0, 0},
    {"MON_EVM_REF_X_LO", MSL_MON_EVM_REF_X_LO, MAP_RO, 0, 0, 0},
    {"MON_EVM_REF_X_HI", MSL_MON_EVM_REF_X_HI, MAP_RO, 0, 0, 0},
    {"MON_EVM_REF_Y_LO", MSL_MON_EVM_REF_Y_LO, MAP_RO, 0, 0, 0},
    {"MON_EVM_REF_Y_HI", MSL_MON_EVM_REF_Y_HI, MAP_RO, 0, 0, 0},
    {"MON_PEVM_NUM", MSL_MON_PEVM_NUM, MAP_RO, 0, 0, 0},
    {"MON_PEVM_CORR_X_LO", MSL_MON_PEVM_CORR_X_LO, MAP_RO, 0, 0, 0},
    {"MON_PEVM_CORR_Y_LO", MSL_MON_PEVM_CORR_Y_LO, MAP_RO, 0, 0, 0},
    {"MON_PEVM_CORR_HI", MSL_MON_PEVM_CORR_HI, MAP_RO, 0, 0, 0},
    {"MON_PEVM_POW_X_LO", MSL_MON_PEVM_POW_X_LO, MAP_RO, 0, 0, 0},
    {"MON_PEVM_POW_Y_LO", MSL_MON_PEVM_POW_Y_LO, MAP_RO, 0, 0, 0},
    {"MON_PEVM_POW_HI", MSL_MON_PEVM_POW_HI, MAP_RO, 0, 0, 0},
    {"CFG_MODE", MSL_CFG_MODE, MAP_RW, 0,
     MSL_CFG_MODE_FORMAT_MASK | MSL_CFG_MODE_CPR_A_MASK | MSL_CFG_MODE_CD_BANK_MASK, 1},
    {"CFG_ING", MSL_CFG_ING, MAP_RW, MSL_CFG_ING_RESET, MSL_CFG_ING_DC_SHIFT_MASK | MSL_CFG_ING_GS_SHIFT_MASK, 1},
    MAP_SKEW(0), MAP_SKEW(1), MAP_SKEW(2), MAP_SKEW(3),
    {"CFG_TIM", MSL_CFG_TIM, MAP_RW, MSL_CFG_TIM_RESET, MSL_CFG_TIM_KP_MASK | MSL_CFG_TIM_KI_MASK, 1},
    {"CFG_EQ", MSL_CFG_EQ, MAP_RW, MSL_CFG_EQ_RESET,
     MSL_CFG_EQ_MU_CMA_MASK | MSL_CFG_EQ_MU_RDE_MASK | MSL_CFG_EQ_MU_DD_MASK, 1},
    {"CFG_FRQ", MSL_CFG_FRQ, MAP_RW, MSL_CFG_FRQ_RESET,
     MSL_CFG_FRQ_KC_MASK | MSL_CFG_FRQ_KP_MASK | MSL_CFG_FRQ_KI_MASK, 1},
    {"CFG_DMP_SCALE", MSL_CFG_DMP_SCALE, MAP_RW, 0, MSL_CFG_DMP_SCALE_MASK, 1},
    MAP_LABEL(0), MAP_LABEL(1), MAP_LABEL(2), MAP_LABEL(3), MAP_LABEL(4),
    MAP_LABEL(5), MAP_LABEL(6), MAP_LABEL(7), MAP_LABEL(8), MAP_LABEL(9),
    MAP_LABEL(10), MAP_LABEL(11), MAP_LABEL(12), MAP_LABEL(13), MAP_LABEL(14),
    MAP_LABEL(15), MAP_LABEL(16), MAP_LABEL(17), MAP_LABEL(18),
    {"CFG_LABEL19", MSL_CFG_LABEL(19), MAP_RW, 0, MSL_CFG_LABEL_LAST_MASK, 1},
};

#define MAP_ENTRIES ((int)(sizeof(map) / sizeof(map[0])))

/* Constants of the header by name */
static const struct {
  const char *name;
  unsigned value;
} named[] = {
    {"CMD_START", MSL_CMD_START},
    {"CMD_STOP", MSL_CMD_STOP},
    {"CMD_APPLY_NOW", MSL_CMD_APPLY_NOW},
    {"CMD_CANCEL", MSL_CMD_CANCEL},
    {"CMD_TIM_LOAD", MSL_CMD_TIM_LOAD},
    {"CMD_EQ_SNAP", MSL_CMD_EQ_SNAP},
    {"CMD_CNT_CLEAR", MSL_CMD_CNT_CLEAR},
    {"STATUS_PENDING", MSL_COMMIT_STATUS_PENDING},
    {"STATUS_STAGED", MSL_COMMIT_STATUS_STAGED},
    {"STATUS_TRAVEL", MSL_COMMIT_STATUS_TRAVEL},
    {"STATUS_CD_WRITABLE", MSL_COMMIT_STATUS_CD_WRITABLE},
    {"STATUS_FIRST_LOCK", MSL_COMMIT_STATUS_FIRST_LOCK},
    {"STATUS_REFUSE_SHIFT", MSL_COMMIT_STATUS_REFUSE_SHIFT},
    {"STATUS_REFUSE_MASK", MSL_COMMIT_STATUS_REFUSE_MASK},
    {"REFUSE_NO_LOCK", MSL_REFUSE_NO_LOCK},
    {"REFUSE_BUSY", MSL_REFUSE_BUSY},
    {"REFUSE_RANGE", MSL_REFUSE_RANGE},
    {"REFUSE_LATE", MSL_REFUSE_LATE},
    {"IRQ_COMMIT_DONE", MSL_IRQ_COMMIT_DONE},
    {"IRQ_COMMIT_REFUSED", MSL_IRQ_COMMIT_REFUSED},
    {"IRQ_COMMIT_CANCELLED", MSL_IRQ_COMMIT_CANCELLED},
    {"IRQ_LOCKED", MSL_IRQ_LOCKED},
    {"IRQ_LOCK_LOST", MSL_IRQ_LOCK_LOST},
    {"IRQ_TIMEOUT", MSL_IRQ_TIMEOUT},
    {"IRQ_SLIP", MSL_IRQ_SLIP},
    {"IRQ_ALIGN_STEP", MSL_IRQ_ALIGN_STEP},
    {"IRQ_EVM_READY", MSL_IRQ_EVM_READY},
    {"IRQ_DROP", MSL_IRQ_DROP},
    {"IRQ_ADC_SAT", MSL_IRQ_ADC_SAT},
    {"IRQ_ALL", MSL_IRQ_ALL},
    {"TIMER_BIDX_MASK", MSL_TIMER_BIDX_MASK},
    {"STEP_MASK", MSL_SEQ_STATUS_STEP_MASK},
    {"STEP_CMA", MSL_STEP_CMA},
    {"STEP_FRAME", MSL_STEP_FRAME},
    {"STEP_ALIGN", MSL_STEP_ALIGN},
    {"STEP_LOCKED", MSL_STEP_LOCKED},
    {"CD_BANK_MASK", MSL_CD_ADDR_BANK_MASK},
    {"CD_ADDR_MASK", MSL_CD_ADDR_ADDR_MASK},
    {"TIM_DELAY_MASK", MSL_TIM_DELAY_MASK},
    {"FORMAT_MASK", MSL_CFG_MODE_FORMAT_MASK},
    {"FORMAT_QAM64", MSL_FORMAT_QAM64},
    {"CPR_A_SHIFT", MSL_CFG_MODE_CPR_A_SHIFT},
    {"EVM_HI_MASK", MSL_MON_EVM_HI_MASK},
    {"STG_OFFSET", MSL_STG_OFFSET},
    {"BUILD_P_SHIFT", MSL_BUILD_P_SHIFT},
    {"BUILD_EQ_TAPS_SHIFT", MSL_BUILD_EQ_TAPS_SHIFT},
    {"BUILD_CPR_W_SHIFT", MSL_BUILD_CPR_W_SHIFT},
    {"BUILD_FMT_SUPPORT_SHIFT", MSL_BUILD_FMT_SUPPORT_SHIFT},
};

#ifdef __cplusplus
extern "C" {
#endif

int tb_map_entries(void) { return MAP_ENTRIES; }

const char *tb_map_name(int i) { return map[i].name; }

int tb_map_offset(int i) { return (int)map[i].offset; }

int tb_map_kind(int i) { return map[i].kind; }

int tb_map_reset(int i) { return (int)map[i].reset; }

int tb_map_mask(int i) { return (int)map[i].mask; }

int tb_map_shadow(int i) { return map[i].shadow; }

/* Offset by register name, or the entry index of an offset with -1 when unmapped */
int tb_map_addr(const char *name) {
  int i;
  for (i = 0; i < MAP_ENTRIES; i++)
    if (!strcmp(map[i].name, name)) return (int)map[i].offset;
  return -1;
}

int tb_map_find(int offset) {
  int i;
  for (i = 0; i < MAP_ENTRIES; i++) {
    if ((int)map[i].offset == offset) return i;
    if (map[i].offset >= MSL_CFG_MODE && (int)MSL_STG(map[i].offset) == offset) return i;
  }
  return -1;
}

int tb_map_const(const char *name) {
  size_t k;
  for (k = 0; k < sizeof(named) / sizeof(named[0]); k++)
    if (!strcmp(named[k].name, name)) return (int)named[k].value;
  return -1;
}

/* SNR in dB of one polarization from the 48-bit EVM sums, REF over ERR */
double tb_evm_snr_db(int ref_lo, int ref_hi, int err_lo, int err_hi) {
  double ref = (double)(uint32_t)ref_lo + 4294967296.0 * (double)((uint32_t)ref_hi & MSL_MON_EVM_HI_MASK);
  double err = (double)(uint32_t)err_lo + 4294967296.0 * (double)((uint32_t)err_hi & MSL_MON_EVM_HI_MASK);
  if (ref <= 0.0 || err <= 0.0) return -1000.0;
  return 10.0 * log10(ref / err);
}

/* Payload Es/N0 in dB from the pilot sums of one polarization: the pilot SNR C^2 / (2 N W - C^2),
   scaled by the mean payload energy over the pilot energy of the channel's constellation. The
   high words hold bits 47:32 of the sum in the 16 bits that hi_shift names. */
double tb_pevm_esn0_db(int format, int num, int corr_lo, int corr_hi, int pow_lo, int pow_hi,
                       int hi_shift) {
  int ci[64], cq[64], n = msl_channel_points(format, ci, cq), k;
  int level = msl_channel_pilot_level(format);
  uint64_t corr_raw = ((uint64_t)(((uint32_t)corr_hi >> hi_shift) & 0xFFFFu) << 32) | (uint32_t)corr_lo;
  uint64_t pow_raw = ((uint64_t)(((uint32_t)pow_hi >> hi_shift) & 0xFFFFu) << 32) | (uint32_t)pow_lo;
  double corr, power, energy = 0.0, noise;

  /* Sign-extend the 48-bit correlation */
  if ((corr_raw >> 47) & 1) corr_raw |= ~(((uint64_t)1 << 48) - 1);
  corr = (double)(int64_t)corr_raw;
  power = (double)pow_raw;
  noise = 2.0 * (double)(uint32_t)num * power - corr * corr;
  if (num == 0 || noise <= 0.0) return -1000.0;
  for (k = 0; k < n; k++) energy += (double)(ci[k] * ci[k] + cq[k] * cq[k]) / n;
  return 10.0 * log10(corr * corr / noise * energy / (2.0 * level * level));
}

/* Nearest grid point of one received value, in odd grid coordinates */
static void decide(int format, double re, double im, int *n_re, int *n_im) {
  static const int largest[4] = {1, 3, 5, 7};
  int m = largest[format & 3];
  int a = 2 * (int)floor(re / 2.0) + 1;
  int b = 2 * (int)floor(im / 2.0) + 1;
  if (a > m) a = m;
  if (a < -m) a = -m;
  if (b > m) b = m;
  if (b < -m) b = -m;

  /* Move a missing 32QAM corner to the nearer point */
  if ((format & 3) == MSL_FMT_QAM32 && abs(a) == 5 && abs(b) == 5) {
    if (fabs(re) >= fabs(im)) b = b > 0 ? 3 : -3;
    else a = a > 0 ? 3 : -3;
  }
  *n_re = a;
  *n_im = b;
}

/* Reference and error power of decisions on one point in AWGN, integrated on a grid */
static void point_powers(int format, double s_re, double s_im, double sigma, double *ref,
                         double *err) {
  enum { HALF = 224 };
  double step = 7.0 * sigma / HALF, weight[2 * HALF + 1], total = 0.0;
  int i, j;
  for (i = 0; i <= 2 * HALF; i++) {
    double x = (i - HALF) * step;
    weight[i] = exp(-x * x / (2.0 * sigma * sigma));
    total += weight[i];
  }
  *ref = 0.0;
  *err = 0.0;
  for (i = 0; i <= 2 * HALF; i++) {
    for (j = 0; j <= 2 * HALF; j++) {
      double w = weight[i] * weight[j] / (total * total);
      double re = s_re + (i - HALF) * step, im = s_im + (j - HALF) * step;
      int n_re, n_im;
      decide(format, re, im, &n_re, &n_im);
      *ref += w * (double)(n_re * n_re + n_im * n_im);
      *err += w * ((re - n_re) * (re - n_re) + (im - n_im) * (im - n_im));
    }
  }
}

/* SNR in dB that an ideal receiver reports as REF over ERR on an AWGN channel. The first
   `lanes` lanes of every block are summed, and the sync and pilot symbols among them sit at
   the pilot level, so they are weighted by their share of those lanes in a superframe. */
double tb_evm_ideal_snr_db(int format, int p, int lanes, double esn0_db) {
  int ci[64], cq[64], n = msl_channel_points(format, ci, cq), k, lane, block;
  int level = msl_channel_pilot_level(format), frame = 0, total = 0;
  double energy = 0.0, sigma, ref = 0.0, err = 0.0, frame_ref = 0.0, frame_err = 0.0, share;
  for (k = 0; k < n; k++) energy += (double)(ci[k] * ci[k] + cq[k] * cq[k]) / n;
  sigma = sqrt(energy / (2.0 * pow(10.0, esn0_db / 10.0)));

  /* Payload points, equally likely */
  for (k = 0; k < n; k++) {
    double r, e;
    point_powers(format, ci[k], cq[k], sigma, &r, &e);
    ref += r / n;
    err += e / n;
  }

  /* Frame symbols, the four pilot-level corners */
  for (k = 0; k < 4; k++) {
    double r, e;
    point_powers(format, (k & 1) ? -level : level, (k & 2) ? -level : level, sigma, &r, &e);
    frame_ref += r / 4.0;
    frame_err += e / 4.0;
  }
  for (block = 0; block < MSL_SF_LEN / p; block++) {
    for (lane = 0; lane < lanes; lane++) {
      int pos = block * p + lane;
      if (pos < MSL_SYNC_LEN || pos % MSL_SUB_LEN == 0) frame++;
      total++;
    }
  }
  share = (double)frame / total;
  ref = (1.0 - share) * ref + share * frame_ref;
  err = (1.0 - share) * err + share * frame_err;
  return 10.0 * log10(ref / err);
}

#ifdef __cplusplus
}
#endif
