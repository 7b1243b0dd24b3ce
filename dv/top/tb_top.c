/* Top-level testbench helpers */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "msl_model.h"
#include "msl_model_dpi.h"
#include "msl_regs.h"

#define TB_SF_RING 8

typedef struct {
  int p;
  int llr_slots;
  int blocks_per_sf;

  /* Transmitted labels per superframe position, ring of superframes */
  int tx_label[TB_SF_RING][MSL_SF_LEN][2];
  int tx_payload[TB_SF_RING][MSL_SF_LEN];
  long long tx_start_cycle[TB_SF_RING];
  long long tx_sf;
  int tx_last_pos;

  /* Receive side */
  long long rx_sf;
  long long sf_offset;
  int matched;
  long long bits;
  long long errors;
  long long payload_symbols;
  long long latency_min;
  long long latency_max;
  int latency_count;
} tb_ber_t;

#ifdef __cplusplus
extern "C" {
#endif

/* Register offsets from the software header */
int tb_reg(const char *name) {
  static const struct {
    const char *name;
    unsigned offset;
  } table[] = {
      {"ID", MSL_ID},
      {"BUILD", MSL_BUILD},
      {"CMD", MSL_CMD},
      {"COMMIT_SF", MSL_COMMIT_SF},
      {"COMMIT_STATUS", MSL_COMMIT_STATUS},
      {"IRQ_STATUS", MSL_IRQ_STATUS},
      {"IRQ_ENABLE", MSL_IRQ_ENABLE},
      {"SF_COUNT", MSL_SF_COUNT},
      {"TIMER", MSL_TIMER},
      {"SEQ_STATUS", MSL_SEQ_STATUS},
      {"SEQ_STEP1", MSL_SEQ_STEP(1)},
      {"TIM_DELAY", MSL_TIM_DELAY},
      {"TIM_PHASE", MSL_TIM_PHASE},
      {"FRM_LOSS", MSL_FRM_LOSS},
      {"CD_ADDR", MSL_CD_ADDR},
      {"CD_DATA", MSL_CD_DATA},
      {"EQ_TAP_ADDR", MSL_EQ_TAP_ADDR},
      {"EQ_TAP_DATA", MSL_EQ_TAP_DATA},
      {"MON_INTERVAL", MSL_MON_INTERVAL},
      {"FRM_STATUS", MSL_FRM_STATUS},
      {"MON_DROP", MSL_MON_DROP},
      {"MON_LOCK_LOSS", MSL_MON_LOCK_LOSS},
      {"CFG_MODE", MSL_CFG_MODE},
      {"CFG_ING", MSL_CFG_ING},
      {"CFG_SKEW0", MSL_CFG_SKEW(0)},
      {"CFG_TIM", MSL_CFG_TIM},
      {"CFG_EQ", MSL_CFG_EQ},
      {"CFG_FRQ", MSL_CFG_FRQ},
      {"CFG_DMP_SCALE", MSL_CFG_DMP_SCALE},
      {"CFG_LABEL0", MSL_CFG_LABEL(0)},
      {"STG_OFFSET", MSL_STG_OFFSET},
      {"CMD_START", MSL_CMD_START},
      {"CMD_STOP", MSL_CMD_STOP},
      {"CMD_APPLY_NOW", MSL_CMD_APPLY_NOW},
      {"CMD_CANCEL", MSL_CMD_CANCEL},
      {"CMD_CNT_CLEAR", MSL_CMD_CNT_CLEAR},
      {"COMMIT_STATUS_PENDING", MSL_COMMIT_STATUS_PENDING},
      {"COMMIT_STATUS_STAGED", MSL_COMMIT_STATUS_STAGED},
      {"COMMIT_STATUS_TRAVEL", MSL_COMMIT_STATUS_TRAVEL},
      {"IRQ_COMMIT_DONE", MSL_IRQ_COMMIT_DONE},
      {"STEP_LOCKED", MSL_STEP_LOCKED},
      {"ID_VALUE", MSL_ID_VALUE},
  };
  size_t k;
  for (k = 0; k < sizeof(table) / sizeof(table[0]); k++)
    if (!strcmp(table[k].name, name)) return (int)table[k].offset;
  fprintf(stderr, "tb_reg: unknown register name %s\n", name);
  return -1;
}

void *tb_ber_new(int p) {
  tb_ber_t *ber = (tb_ber_t *)calloc(1, sizeof(*ber));
  msl_geom_t geom;
  if (!ber || msl_geom_init(&geom, p) != 0) {
    free(ber);
    return NULL;
  }
  ber->p = p;
  ber->llr_slots = geom.llr_slots;
  ber->blocks_per_sf = geom.blocks_per_sf;
  ber->tx_sf = -1;
  ber->tx_last_pos = MSL_SF_LEN;
  ber->rx_sf = -1;
  ber->latency_min = -1;
  return ber;
}

/* Record the symbols the channel sent in one cycle */
void tb_ber_tx(void *handle, long long cycle, const svOpenArrayHandle bits_x,
               const svOpenArrayHandle bits_y, const svOpenArrayHandle info) {
  tb_ber_t *ber = (tb_ber_t *)handle;
  int bx[MSL_P_MAX], by[MSL_P_MAX], inf[MSL_P_MAX];
  int k;
  msl_dpi_get_ints(bits_x, bx, ber->p);
  msl_dpi_get_ints(bits_y, by, ber->p);
  msl_dpi_get_ints(info, inf, ber->p);
  for (k = 0; k < ber->p; k++) {
    int pos = (inf[k] >> 3) & (MSL_SF_LEN - 1);
    int slot;
    if (pos < ber->tx_last_pos) {
      ber->tx_sf++;
      slot = (int)(ber->tx_sf % TB_SF_RING);
      memset(ber->tx_payload[slot], 0, sizeof(ber->tx_payload[slot]));
      ber->tx_start_cycle[slot] = pos == 0 ? cycle : -1;
    }
    ber->tx_last_pos = pos;
    slot = (int)(ber->tx_sf % TB_SF_RING);
    ber->tx_label[slot][pos][0] = bx[k];
    ber->tx_label[slot][pos][1] = by[k];
    ber->tx_payload[slot][pos] = inf[k] & 1;
  }
}

static int beat_llr(const uint32_t *tdata, int slot_index, int slots, int bit) {
  int pos = (slot_index * slots + bit) * MSL_W_LLR;
  return (int)((tdata[pos / 32] >> (pos % 32)) & 0xf);
}

/* Errors of one received superframe block against a transmitted superframe */
static long long block_errors(const tb_ber_t *ber, long long tx_sf, int bidx, int bits,
                              const uint32_t *tdata, const uint32_t *tuser, long long *symbols) {
  int slot = (int)(tx_sf % TB_SF_RING);
  long long errors = 0;
  int m;
  *symbols = 0;
  for (m = 0; m < 2 * ber->p; m++) {
    int lane = m / 2, pol = m % 2;
    int pos = bidx * ber->p + lane;
    int i;
    if (!((tuser[m / 32] >> (m % 32)) & 1)) continue;
    (*symbols)++;
    if (!ber->tx_payload[slot][pos]) errors += bits;
    for (i = 0; i < bits; i++) {
      int hard = (beat_llr(tdata, m, ber->llr_slots, i) >> 3) & 1;
      if (hard != ((ber->tx_label[slot][pos][pol] >> i) & 1)) errors++;
    }
  }
  return errors;
}

/* Count bit errors of one accepted beat. Returns the errors of this beat, or -1 before the
   first superframe start. */
long long tb_ber_rx(void *handle, long long cycle, const svOpenArrayHandle tdata_words,
                    const svOpenArrayHandle tuser_words) {
  static const int bits_of[4] = {2, 4, 5, 6};
  tb_ber_t *ber = (tb_ber_t *)handle;
  uint32_t tdata[MSL_TDATA_WORDS_MAX];
  uint32_t tuser[MSL_TUSER_WORDS_MAX];
  int fmt_lsb = 2 * ber->p;
  int fmt, bidx, sfs, bits;
  long long errors, symbols = 0;

  msl_dpi_get_ints(tdata_words, (int *)tdata, MSL_TDATA_WORDS_MAX);
  msl_dpi_get_ints(tuser_words, (int *)tuser, MSL_TUSER_WORDS_MAX);
  fmt = (int)msl_cfg_field(tuser, fmt_lsb, 2);
  bidx = (int)msl_cfg_field(tuser, fmt_lsb + 2, MSL_W_BIDX);
  sfs = (int)msl_cfg_field(tuser, fmt_lsb + 2 + MSL_W_BIDX, 1);
  bits = bits_of[fmt];

  if (sfs) ber->rx_sf++;
  if (ber->rx_sf < 0) return -1;

  /* Pair the first received superframe with the transmitted one that fits it best */
  if (!ber->matched) {
    long long best = -1, best_errors = 0, candidate;
    for (candidate = ber->tx_sf; candidate >= 0 && candidate > ber->tx_sf - TB_SF_RING + 1;
         candidate--) {
      long long e = block_errors(ber, candidate, bidx, bits, tdata, tuser, &symbols);
      if (best < 0 || e < best_errors) {
        best = candidate;
        best_errors = e;
      }
    }
    if (best < 0) return -1;
    ber->sf_offset = best - ber->rx_sf;
    ber->matched = 1;
  }

  errors = block_errors(ber, ber->rx_sf + ber->sf_offset, bidx, bits, tdata, tuser, &symbols);
  ber->errors += errors;
  ber->bits += symbols * bits;
  ber->payload_symbols += symbols;

  /* Latency from the cycle the superframe start left the channel */
  if (sfs) {
    long long start = ber->tx_start_cycle[(ber->rx_sf + ber->sf_offset) % TB_SF_RING];
    if (start >= 0) {
      long long latency = cycle - start;
      if (ber->latency_min < 0 || latency < ber->latency_min) ber->latency_min = latency;
      if (latency > ber->latency_max) ber->latency_max = latency;
      ber->latency_count++;
    }
  }
  return errors;
}

/* Pair the next received superframe afresh, after a relock */
void tb_ber_restart(void *handle) {
  tb_ber_t *ber = (tb_ber_t *)handle;
  ber->matched = 0;
  ber->rx_sf = -1;
}

void tb_ber_report(void *handle, long long *bits, long long *errors, int *latency_min,
                   int *latency_max, int *latency_count) {
  tb_ber_t *ber = (tb_ber_t *)handle;
  *bits = ber->bits;
  *errors = ber->errors;
  *latency_min = (int)ber->latency_min;
  *latency_max = (int)ber->latency_max;
  *latency_count = ber->latency_count;
}

#ifdef __cplusplus
}
#endif
