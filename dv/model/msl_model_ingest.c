/* Ingest model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define ING_LATENCY 11
#define ING_RING 16
#define ING_HISTORY 32

typedef struct {
  int x[2 * MSL_S_MAX];
  int y[2 * MSL_S_MAX];
  int valid;
  int sat;
} ingest_slot_t;

struct msl_ingest_model {
  msl_geom_t geom;

  /* Active settings */
  int skew_int[4];
  int weight[4][3];
  int dc_shift;
  int gs_shift;

  /* Codes of the previous block, for the skew filter */
  int history[4][ING_HISTORY];

  /* Estimators and their values after the update of each block */
  int64_t acc[4];
  int64_t acc_after[ING_RING][4];
  int64_t corr[2];
  int64_t gain[2];
  int64_t corr_after[ING_RING][2];
  int64_t gain_after[ING_RING][2];

  long long cycle;
  ingest_slot_t slot[ING_RING];
};

static int ring_index(long long cycle) { return (int)(((cycle % ING_RING) + ING_RING) % ING_RING); }

static void ingest_load(msl_ingest_model_t *m, const uint32_t *cfg) {
  int lane;
  for (lane = 0; lane < 4; lane++) {
    int field = (int)msl_cfg_field(cfg, MSL_CFG_ING_SKEW_LSB + MSL_W_SKEW * lane, MSL_W_SKEW);
    int f = field & 63;
    m->skew_int[lane] = field >> 6;
    m->weight[lane][0] = f * (f - 64);
    m->weight[lane][1] = 8192 - f * (f + 64);
    m->weight[lane][2] = f * (192 - f);
  }
  m->dc_shift = (int)msl_cfg_field(cfg, MSL_CFG_ING_DC_SHIFT_LSB, MSL_W_SHIFT);
  m->gs_shift = (int)msl_cfg_field(cfg, MSL_CFG_ING_GS_SHIFT_LSB, MSL_W_SHIFT);
}

static void ingest_reset(msl_ingest_model_t *m) {
  uint32_t reset_cfg[MSL_CFG_WORDS];
  int k, lane, pol;
  msl_cfg_reset(reset_cfg);
  ingest_load(m, reset_cfg);
  memset(m->history, 0, sizeof(m->history));
  for (lane = 0; lane < 4; lane++) m->acc[lane] = 0;
  for (pol = 0; pol < 2; pol++) {
    m->corr[pol] = 0;
    m->gain[pol] = 16384;
  }
  for (k = 0; k < ING_RING; k++) {
    for (lane = 0; lane < 4; lane++) m->acc_after[k][lane] = 0;
    for (pol = 0; pol < 2; pol++) {
      m->corr_after[k][pol] = 0;
      m->gain_after[k][pol] = 16384;
    }
  }
}

msl_ingest_model_t *msl_ingest_create(int p) {
  msl_ingest_model_t *m = (msl_ingest_model_t *)calloc(1, sizeof(msl_ingest_model_t));
  if (!m) return NULL;
  if (msl_geom_init(&m->geom, p) != 0) {
    free(m);
    return NULL;
  }
  ingest_reset(m);
  return m;
}

void msl_ingest_destroy(msl_ingest_model_t *m) { free(m); }

void msl_ingest_peek(const msl_ingest_model_t *m, int rst_n, msl_ingest_out_t *out) {
  const ingest_slot_t *slot = &m->slot[ring_index(m->cycle - ING_LATENCY)];
  int words = 2 * m->geom.s;
  memcpy(out->ing_x, slot->x, words * sizeof(int));
  memcpy(out->ing_y, slot->y, words * sizeof(int));
  out->ing_valid = rst_n ? slot->valid : 0;
  out->ing_sat = rst_n ? slot->sat : 0;
}

void msl_ingest_step(msl_ingest_model_t *m, const msl_ingest_in_t *in, msl_ingest_out_t *out) {
  const int s = m->geom.s;
  const int *ports[4] = {in->adc_xi, in->adc_xq, in->adc_yi, in->adc_yq};
  long long t = m->cycle;
  ingest_slot_t *slot = &m->slot[ring_index(t)];
  int codes[4][ING_HISTORY + MSL_S_MAX];
  int v[4][MSL_S_MAX];
  int live = in->rst_n && in->adc_valid;
  int sat = 0, lane, pol, n, k;

  msl_ingest_peek(m, in->rst_n, out);

  /* Reset clears every block in flight */
  if (!in->rst_n) {
    ingest_reset(m);
    for (k = 0; k < ING_RING; k++) {
      m->slot[k].valid = 0;
      m->slot[k].sat = 0;
    }
  } else if (in->seq_ing_apply) ingest_load(m, in->reg_stg_cfg);

  /* Gather codes behind the history of the previous block */
  for (lane = 0; lane < 4; lane++) {
    memcpy(codes[lane], m->history[lane], ING_HISTORY * sizeof(int));
    for (n = 0; n < s; n++) {
      int code = live ? (int)msl_wrap(ports[lane][n], MSL_W_ADC) : 0;
      codes[lane][ING_HISTORY + n] = code;
      if (live && (code == -128 || code == 127)) sat |= 1 << lane;
    }
  }

  /* Skew filter and DC removal */
  for (lane = 0; lane < 4; lane++) {
    const int *w = m->weight[lane];
    int64_t dcq = m->acc_after[ring_index(t - 3)][lane] >> 3;
    int64_t sum = 0;
    for (n = 0; n < s; n++) {
      const int *a = &codes[lane][ING_HISTORY + n - m->skew_int[lane]];
      int64_t y = (int64_t)w[0] * (a[0] + a[-3]) + (int64_t)w[1] * a[-1] + (int64_t)w[2] * a[-2];
      v[lane][n] = (int)msl_sat((y - dcq + 2048) >> 12, 10);
      sum += codes[lane][ING_HISTORY + n];
    }
    if (in->rst_n && live && !((sat >> lane) & 1)) {
      int64_t x = sum * ((int64_t)1 << (16 - msl_clog2(s)));
      int shift = m->dc_shift;
      m->acc[lane] = msl_wrap(m->acc[lane] + (x >> shift) - (m->acc[lane] >> shift), 26);
    }
    m->acc_after[ring_index(t)][lane] = m->acc[lane];
  }

  /* Gram-Schmidt per polarization */
  for (pol = 0; pol < 2; pol++) {
    int64_t c = m->corr_after[ring_index(t - 9)][pol];
    int64_t g = m->gain_after[ring_index(t - 10)][pol];
    int64_t rc = 0, rg = 0;
    int *dest = pol ? slot->y : slot->x;
    for (n = 0; n < s; n++) {
      int64_t i = v[2 * pol][n], q = v[2 * pol + 1][n];
      int64_t qo = msl_sat((q * 16384 - c * i + 8192) >> 14, 11);
      int64_t qg = msl_sat((g * qo + 8192) >> 14, 10);
      dest[2 * n] = (int)i;
      dest[2 * n + 1] = (int)qg;
      if (n < 32) {
        rc += i * qo;
        rg += i * i - qg * qg;
      }
    }
    if (in->rst_n && live && !((sat >> (2 * pol)) & 3)) {
      int shift = m->gs_shift + 8;
      int64_t half = (int64_t)1 << (shift - 1);
      int64_t gain = m->gain[pol] + ((rg + half) >> shift);
      m->corr[pol] = msl_sat(m->corr[pol] + ((rc + half) >> shift), 16);
      m->gain[pol] = gain < 0 ? 0 : (gain > 65535 ? 65535 : gain);
    }
    m->corr_after[ring_index(t)][pol] = m->corr[pol];
    m->gain_after[ring_index(t)][pol] = m->gain[pol];
  }

  /* Keep the codes the next block's filter reaches back to */
  for (lane = 0; lane < 4; lane++)
    for (k = 0; k < ING_HISTORY; k++) m->history[lane][k] = codes[lane][s + k];

  slot->valid = in->rst_n ? (in->adc_valid != 0) : 0;
  slot->sat = in->rst_n ? sat : 0;
  m->cycle++;
}

#ifndef MSL_MODEL_NO_DPI
#include "msl_model_dpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void *msl_ingest_model_new(int p) { return msl_ingest_create(p); }

void msl_ingest_model_step(void *handle, int rst_n, const svOpenArrayHandle adc_xi,
                           const svOpenArrayHandle adc_xq, const svOpenArrayHandle adc_yi,
                           const svOpenArrayHandle adc_yq, int adc_valid,
                           const svBitVecVal *reg_stg_cfg, int seq_ing_apply,
                           const svOpenArrayHandle ing_x, const svOpenArrayHandle ing_y,
                           int *ing_valid, int *ing_sat) {
  msl_ingest_model_t *m = (msl_ingest_model_t *)handle;
  static msl_ingest_in_t in;
  static msl_ingest_out_t out;
  int s = m->geom.s;

  in.rst_n = rst_n;
  msl_dpi_get_ints(adc_xi, in.adc_xi, s);
  msl_dpi_get_ints(adc_xq, in.adc_xq, s);
  msl_dpi_get_ints(adc_yi, in.adc_yi, s);
  msl_dpi_get_ints(adc_yq, in.adc_yq, s);
  in.adc_valid = adc_valid;
  msl_dpi_get_cfg(reg_stg_cfg, in.reg_stg_cfg);
  in.seq_ing_apply = seq_ing_apply;
  msl_ingest_step(m, &in, &out);

  msl_dpi_put_ints(ing_x, out.ing_x, 2 * s);
  msl_dpi_put_ints(ing_y, out.ing_y, 2 * s);
  *ing_valid = out.ing_valid;
  *ing_sat = out.ing_sat;
}

void msl_ingest_model_free(void *handle) { msl_ingest_destroy((msl_ingest_model_t *)handle); }

#ifdef __cplusplus
}
#endif
#endif
