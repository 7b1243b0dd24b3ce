/* Ingest, floating-point twin */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define FING_LATENCY 11
#define FING_RING 16
#define FING_HISTORY 32

typedef struct {
  double x[2 * MSL_S_MAX];
  double y[2 * MSL_S_MAX];
  int valid;
  int sat;
} fingest_slot_t;

struct msl_ingest_float {
  msl_geom_t geom;
  int skew_int[4];
  double weight[4][3];
  int dc_shift;
  int gs_shift;
  double history[4][FING_HISTORY];

  /* DC in codes, correlation and gain as real numbers */
  double dc[4];
  double dc_after[FING_RING][4];
  double corr[2];
  double gain[2];
  double corr_after[FING_RING][2];
  double gain_after[FING_RING][2];

  long long cycle;
  fingest_slot_t slot[FING_RING];
};

static int fing_ring(long long cycle) { return (int)(((cycle % FING_RING) + FING_RING) % FING_RING); }

static void fingest_load(msl_ingest_float_t *m, const uint32_t *cfg) {
  int lane;
  for (lane = 0; lane < 4; lane++) {
    int field = (int)msl_cfg_field(cfg, MSL_CFG_ING_SKEW_LSB + MSL_W_SKEW * lane, MSL_W_SKEW);
    double f = field & 63;
    m->skew_int[lane] = field >> 6;
    m->weight[lane][0] = f * (f - 64) / 8192.0;
    m->weight[lane][1] = (8192 - f * (f + 64)) / 8192.0;
    m->weight[lane][2] = f * (192 - f) / 8192.0;
  }
  m->dc_shift = (int)msl_cfg_field(cfg, MSL_CFG_ING_DC_SHIFT_LSB, MSL_W_SHIFT);
  m->gs_shift = (int)msl_cfg_field(cfg, MSL_CFG_ING_GS_SHIFT_LSB, MSL_W_SHIFT);
}

static void fingest_reset(msl_ingest_float_t *m) {
  uint32_t reset_cfg[MSL_CFG_WORDS];
  int k, pol;
  msl_cfg_reset(reset_cfg);
  fingest_load(m, reset_cfg);
  memset(m->history, 0, sizeof(m->history));
  memset(m->dc, 0, sizeof(m->dc));
  memset(m->dc_after, 0, sizeof(m->dc_after));
  for (pol = 0; pol < 2; pol++) {
    m->corr[pol] = 0.0;
    m->gain[pol] = 1.0;
  }
  for (k = 0; k < FING_RING; k++)
    for (pol = 0; pol < 2; pol++) {
      m->corr_after[k][pol] = 0.0;
      m->gain_after[k][pol] = 1.0;
    }
}

msl_ingest_float_t *msl_ingest_float_create(int p) {
  msl_ingest_float_t *m = (msl_ingest_float_t *)calloc(1, sizeof(msl_ingest_float_t));
  if (!m) return NULL;
  if (msl_geom_init(&m->geom, p) != 0) {
    free(m);
    return NULL;
  }
  fingest_reset(m);
  return m;
}

void msl_ingest_float_destroy(msl_ingest_float_t *m) { free(m); }

void msl_ingest_float_peek(const msl_ingest_float_t *m, int rst_n, msl_ingest_fout_t *out) {
  const fingest_slot_t *slot = &m->slot[fing_ring(m->cycle - FING_LATENCY)];
  memcpy(out->ing_x, slot->x, 2 * m->geom.s * sizeof(double));
  memcpy(out->ing_y, slot->y, 2 * m->geom.s * sizeof(double));
  out->ing_valid = rst_n ? slot->valid : 0;
  out->ing_sat = rst_n ? slot->sat : 0;
}

void msl_ingest_float_step(msl_ingest_float_t *m, const msl_ingest_fin_t *in, msl_ingest_fout_t *out) {
  const int s = m->geom.s;
  const double *ports[4] = {in->adc_xi, in->adc_xq, in->adc_yi, in->adc_yq};
  long long t = m->cycle;
  fingest_slot_t *slot = &m->slot[fing_ring(t)];
  double codes[4][FING_HISTORY + MSL_S_MAX];
  double v[4][MSL_S_MAX];
  int live = in->rst_n && in->adc_valid;
  int sat = 0, lane, pol, n, k;

  msl_ingest_float_peek(m, in->rst_n, out);

  /* Reset clears every block in flight */
  if (!in->rst_n) {
    fingest_reset(m);
    for (k = 0; k < FING_RING; k++) {
      m->slot[k].valid = 0;
      m->slot[k].sat = 0;
    }
  } else if (in->seq_ing_apply) fingest_load(m, in->reg_stg_cfg);

  for (lane = 0; lane < 4; lane++) {
    memcpy(codes[lane], m->history[lane], FING_HISTORY * sizeof(double));
    for (n = 0; n < s; n++) {
      double code = live ? ports[lane][n] : 0.0;
      codes[lane][FING_HISTORY + n] = code;
      if (live && (code <= -128.0 || code >= 127.0)) sat |= 1 << lane;
    }
  }

  /* Skew, DC removal, output in half codes */
  for (lane = 0; lane < 4; lane++) {
    const double *w = m->weight[lane];
    double dc = m->dc_after[fing_ring(t - 3)][lane], sum = 0.0;
    for (n = 0; n < s; n++) {
      const double *a = &codes[lane][FING_HISTORY + n - m->skew_int[lane]];
      double y = w[0] * (a[0] + a[-3]) + w[1] * a[-1] + w[2] * a[-2];
      v[lane][n] = 2.0 * (y - dc);
      sum += codes[lane][FING_HISTORY + n];
    }
    if (live && !((sat >> lane) & 1)) {
      double leak = 1.0 / (double)(1 << m->dc_shift);
      m->dc[lane] += (sum / s - m->dc[lane]) * leak;
    }
    m->dc_after[fing_ring(t)][lane] = m->dc[lane];
  }

  /* Gram-Schmidt with the same steps as the fixed model, in real units */
  for (pol = 0; pol < 2; pol++) {
    double c = m->corr_after[fing_ring(t - 9)][pol];
    double g = m->gain_after[fing_ring(t - 10)][pol];
    double rc = 0.0, rg = 0.0, step = 1.0 / (16384.0 * (double)(1 << (m->gs_shift + 8)));
    double *dest = pol ? slot->y : slot->x;
    for (n = 0; n < s; n++) {
      double i = v[2 * pol][n], q = v[2 * pol + 1][n];
      double qo = q - c * i, qg = g * qo;
      dest[2 * n] = i;
      dest[2 * n + 1] = qg;
      if (n < 32) {
        rc += i * qo;
        rg += i * i - qg * qg;
      }
    }
    if (live && !((sat >> (2 * pol)) & 3)) {
      m->corr[pol] += rc * step;
      m->gain[pol] += rg * step;
      if (m->gain[pol] < 0.0) m->gain[pol] = 0.0;
    }
    m->corr_after[fing_ring(t)][pol] = m->corr[pol];
    m->gain_after[fing_ring(t)][pol] = m->gain[pol];
  }

  for (lane = 0; lane < 4; lane++)
    for (k = 0; k < FING_HISTORY; k++) m->history[lane][k] = codes[lane][s + k];

  slot->valid = in->rst_n ? (in->adc_valid != 0) : 0;
  slot->sat = in->rst_n ? sat : 0;
  m->cycle++;
}
