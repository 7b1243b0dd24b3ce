/* Adaptive equalizer, floating-point twin */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define FEQ_LATENCY 8
#define FEQ_RING 128
#define FEQ_SPAN (2 * MSL_G + MSL_TAPS_MAX)

typedef struct {
  int live;
  int mode;
  int mu;
  double x[2 * FEQ_SPAN];
  double y[2 * FEQ_SPAN];
  double ex[2 * MSL_G];
  double ey[2 * MSL_G];
} feq_update_t;

typedef struct {
  double x[2 * MSL_P_MAX];
  double y[2 * MSL_P_MAX];
  int tag;
} feq_slot_t;

struct msl_equalizer_float {
  msl_geom_t geom;
  int taps;
  int err_latency;
  double tap[4][MSL_TAPS_MAX][2];
  int fmt;
  int mu_cma;
  int mu_rde;
  int mu_dd;
  double hist[2][2 * MSL_TAPS_MAX];
  long long cycle;
  feq_slot_t slot[FEQ_RING];
  feq_update_t update[FEQ_RING];
};

static const double feq_cma[4] = {32768, 54067, 60365, 92800};
static const double feq_cma_scale[4] = {16.0, 16.0, 16.0, 64.0};
static const double feq_grid_rms[4] = {181.019336, 202.385770, 214.662526, 259.229628};
static const double feq_rings[4][9] = {
    {32768},
    {8192, 40960, 73728},
    {4608, 23040, 41472, 59904, 78336},
    {3200, 16000, 28800, 41600, 54400, 80000, 92800, 118400, 156800}};
static const double feq_thresholds[4][8] = {
    {0},
    {24576, 57344},
    {13824, 32256, 50688, 69120},
    {9600, 22400, 35200, 48000, 67200, 86400, 105600, 137600}};
static const int feq_count[4] = {1, 3, 5, 9};

static int feq_ring(long long cycle) { return (int)(((cycle % FEQ_RING) + FEQ_RING) % FEQ_RING); }

static void feq_start(msl_equalizer_float_t *m) {
  int centre = (m->taps - 1) / 2;
  memset(m->tap, 0, sizeof(m->tap));
  m->tap[0][centre][0] = 1.0;
  m->tap[3][centre][0] = 1.0;
}

static void feq_cancel(msl_equalizer_float_t *m) {
  int k;
  for (k = 0; k < FEQ_RING; k++) m->update[k].live = 0;
}

msl_equalizer_float_t *msl_equalizer_float_create(int p) {
  msl_equalizer_float_t *m = (msl_equalizer_float_t *)calloc(1, sizeof(msl_equalizer_float_t));
  if (!m) return NULL;
  if (msl_geom_init(&m->geom, p) != 0) {
    free(m);
    return NULL;
  }
  m->taps = m->geom.eq_taps;
  m->err_latency = 4 + 31 + 4 / m->geom.sub_blocks;
  feq_start(m);
  return m;
}

void msl_equalizer_float_destroy(msl_equalizer_float_t *m) { free(m); }

void msl_equalizer_float_set_err_latency(msl_equalizer_float_t *m, int cycles) { m->err_latency = cycles; }

/* Tap count other than the build's, for experiments. Only T = 3 mod 4 keeps the centre tap on an
   even sample, so the start taps pass symbol centres. Returns -1 for any other count. */
int msl_equalizer_float_set_taps(msl_equalizer_float_t *m, int taps) {
  if (taps < 3 || taps > MSL_TAPS_MAX || taps % 4 != 3) return -1;
  m->taps = taps;
  memset(m->hist, 0, sizeof(m->hist));
  feq_start(m);
  return 0;
}

void msl_equalizer_float_tap(const msl_equalizer_float_t *m, int fir, int tap, double *re, double *im) {
  *re = m->tap[fir & 3][tap][0];
  *im = m->tap[fir & 3][tap][1];
}

void msl_equalizer_float_peek(const msl_equalizer_float_t *m, int rst_n, msl_equalizer_fout_t *out) {
  const feq_slot_t *slot = &m->slot[feq_ring(m->cycle - FEQ_LATENCY)];
  if (!rst_n) {
    memset(out, 0, sizeof(*out));
    return;
  }
  memcpy(out->eq_x, slot->x, 2 * m->geom.p * sizeof(double));
  memcpy(out->eq_y, slot->y, 2 * m->geom.p * sizeof(double));
  out->eq_tag = slot->tag;
}

/* Pin turn from the centre taps, +1 while the square of their determinant has a non-negative angle */
static int feq_pin_turn(const msl_equalizer_float_t *m) {
  int c = (m->taps - 1) / 2;
  const double *xx = m->tap[0][c], *xy = m->tap[1][c], *yx = m->tap[2][c], *yy = m->tap[3][c];
  double det_r = xx[0] * yy[0] - xx[1] * yy[1] - (xy[0] * yx[0] - xy[1] * yx[1]);
  double det_i = xx[0] * yy[1] + xx[1] * yy[0] - (xy[0] * yx[1] + xy[1] * yx[0]);
  return ((det_r >= 0) == (det_i >= 0)) ? 1 : -1;
}

static void feq_radius_error(int mode, int fmt, const double *z, double *e) {
  double r2 = z[0] * z[0] + z[1] * z[1], radius = feq_cma[fmt], d, scale = feq_cma_scale[fmt];
  if (mode == MSL_EQ_MODE_RDE) {
    int ring = 0;
    while (ring < feq_count[fmt] - 1 && r2 >= feq_thresholds[fmt][ring]) ring++;
    radius = feq_rings[fmt][ring];
    scale = 16.0;
  }
  d = (r2 - radius) / scale;
  e[0] = z[0] * d / 2048.0;
  e[1] = z[1] * d / 2048.0;
}

/* Same step as the fixed accumulator update, delta * 2^(12 - mu) in units of 2^-30 */
static void feq_apply(msl_equalizer_float_t *m, const feq_update_t *u) {
  int fir, t, k;
  double scale = ldexp(1.0, 12 - u->mu - 30);
  for (fir = 0; fir < 4; fir++) {
    const double *err = (fir < 2) ? u->ex : u->ey;
    const double *smp = (fir & 1) ? u->y : u->x;
    for (t = 0; t < m->taps; t++) {
      double gr = 0.0, gi = 0.0;
      for (k = 0; k < MSL_G; k++) {
        int at = 2 * k + 1 - t + (m->taps - 2);
        double er = err[2 * k], ei = err[2 * k + 1], xr = smp[2 * at], xi = smp[2 * at + 1];
        gr += er * xr + ei * xi;
        gi += ei * xr - er * xi;
      }
      m->tap[fir][t][0] -= gr * scale;
      m->tap[fir][t][1] -= gi * scale;
    }
  }
}

void msl_equalizer_float_step(msl_equalizer_float_t *m, const msl_equalizer_fin_t *in,
                              msl_equalizer_fout_t *out) {
  const int taps = m->taps, s = m->geom.s, p = m->geom.p, before = taps - 2;
  long long c = m->cycle;
  feq_slot_t *slot = &m->slot[feq_ring(c)];
  double smp[2][2 * (MSL_TAPS_MAX + MSL_S_MAX)];
  int pol, k, t, fir, mode;
  double gain;
  feq_update_t *u;

  msl_equalizer_float_peek(m, in->rst_n, out);

  if (!in->rst_n) {
    feq_start(m);
    m->fmt = 0;
    m->mu_cma = MSL_CFG_EQ_MU_CMA_RESET;
    m->mu_rde = MSL_CFG_EQ_MU_RDE_RESET;
    m->mu_dd = MSL_CFG_EQ_MU_DD_RESET;
    memset(m->hist, 0, sizeof(m->hist));
    memset(m->slot, 0, sizeof(m->slot));
    feq_cancel(m);
    m->cycle++;
    return;
  }

  gain = 0.0;
  if ((in->cdc_tag >> MSL_TAG_PRE) & 1) {
    int fmt = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FMT_LSB, 2);
    if (fmt != m->fmt) gain = feq_grid_rms[fmt] / feq_grid_rms[m->fmt];
  }
  if ((in->cdc_tag >> MSL_TAG_COMMIT) & 1) {
    m->fmt = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FMT_LSB, 2);
    m->mu_cma = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_EQ_MU_CMA_LSB, 4);
    m->mu_rde = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_EQ_MU_RDE_LSB, 4);
    m->mu_dd = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_EQ_MU_DD_LSB, 4);
  }

  for (pol = 0; pol < 2; pol++) {
    const double *cur = pol ? in->cdc_y : in->cdc_x;
    memcpy(smp[pol], m->hist[pol], 2 * before * sizeof(double));
    memcpy(smp[pol] + 2 * before, cur, 2 * s * sizeof(double));
    memcpy(m->hist[pol], smp[pol] + 2 * s, 2 * before * sizeof(double));
  }

  for (k = 0; k < p; k++) {
    double a[2][2] = {{0, 0}, {0, 0}};
    for (t = 0; t < taps; t++) {
      int at = 2 * k + 1 - t + before;
      for (fir = 0; fir < 4; fir++) {
        double hr = m->tap[fir][t][0], hi = m->tap[fir][t][1];
        double xr = smp[fir & 1][2 * at], xi = smp[fir & 1][2 * at + 1];
        a[fir >> 1][0] += hr * xr - hi * xi;
        a[fir >> 1][1] += hr * xi + hi * xr;
      }
    }
    for (pol = 0; pol < 2; pol++) {
      double *dest = pol ? slot->y : slot->x;
      dest[2 * k] = a[pol][0];
      dest[2 * k + 1] = a[pol][1];
    }
  }
  slot->tag = in->cdc_tag & ((1 << MSL_W_TAG) - 1);

  mode = in->seq_eq_mode & 3;
  u = &m->update[feq_ring(c)];
  u->live = ((in->cdc_tag >> MSL_TAG_VALID) & 1) && mode != MSL_EQ_MODE_HOLD;
  u->mode = mode;
  u->mu = mode == MSL_EQ_MODE_CMA ? m->mu_cma : (mode == MSL_EQ_MODE_RDE ? m->mu_rde : m->mu_dd);
  memcpy(u->x, smp[0], 2 * (2 * MSL_G + before) * sizeof(double));
  memcpy(u->y, smp[1], 2 * (2 * MSL_G + before) * sizeof(double));
  if (mode == MSL_EQ_MODE_CMA || mode == MSL_EQ_MODE_RDE) {
    for (k = 0; k < MSL_G; k++) {
      feq_radius_error(mode, m->fmt, &slot->x[2 * k], &u->ex[2 * k]);
      feq_radius_error(mode, m->fmt, &slot->y[2 * k], &u->ey[2 * k]);
    }
  } else if (mode == MSL_EQ_MODE_DD) {
    double turn = feq_pin_turn(m) / 32.0;
    for (k = 0; k < MSL_G; k++) {
      u->ex[2 * k] = -turn * slot->x[2 * k + 1];
      u->ex[2 * k + 1] = turn * slot->x[2 * k];
      u->ey[2 * k] = -turn * slot->y[2 * k + 1];
      u->ey[2 * k + 1] = turn * slot->y[2 * k];
    }
  }

  u = &m->update[feq_ring(c - FEQ_LATENCY - m->err_latency)];
  if (u->live && u->mode == MSL_EQ_MODE_DD) {
    for (k = 0; k < 2 * MSL_G; k++) {
      u->ex[k] = in->cpr_err_valid ? in->cpr_err_x[k] + u->ex[k] : 0.0;
      u->ey[k] = in->cpr_err_valid ? in->cpr_err_y[k] + u->ey[k] : 0.0;
    }
  }

  if (in->seq_eq_init || in->seq_eq_swap || gain != 0.0) {
    feq_cancel(m);
    if (in->seq_eq_init) {
      feq_start(m);
    } else if (in->seq_eq_swap) {
      for (t = 0; t < taps; t++)
        for (k = 0; k < 2; k++) {
          double keep = m->tap[0][t][k];
          m->tap[0][t][k] = m->tap[2][t][k];
          m->tap[2][t][k] = keep;
          keep = m->tap[1][t][k];
          m->tap[1][t][k] = m->tap[3][t][k];
          m->tap[3][t][k] = keep;
        }
    }
    if (!in->seq_eq_init && gain != 0.0)
      for (fir = 0; fir < 4; fir++)
        for (t = 0; t < taps; t++)
          for (k = 0; k < 2; k++) m->tap[fir][t][k] *= gain;
  } else {
    u = &m->update[feq_ring(c - FEQ_LATENCY - m->err_latency - 8)];
    if (u->live) feq_apply(m, u);
    u->live = 0;
  }
  m->cycle++;
}
