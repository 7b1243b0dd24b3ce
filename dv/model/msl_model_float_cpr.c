/* Carrier phase recovery, floating-point twin */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define CPRF_RING 16
#define CPRF_TURN (2.0 * 3.14159265358979323846)

typedef struct {
  int valid;
  int epoch;
  int fmt;
  int window;
  double x[2 * MSL_P_MAX];
  double y[2 * MSL_P_MAX];
  double psum[2][MSL_P_MAX / MSL_SUB_LEN];
  double qsum[2][MSL_P_MAX / MSL_SUB_LEN];
} cprf_block_t;

struct msl_cpr_float {
  msl_geom_t geom;
  int ahead;
  long long count;
  double unwrap_raw[2];
  int unwrap_quad[2];
  cprf_block_t ring[CPRF_RING];
};

static const int cprf_shift[4] = {1, 1, 3, 1};
static const int cprf_limit9[4] = {0, 64, 56, 48};

msl_cpr_float_t *msl_cpr_float_create(int p) {
  msl_cpr_float_t *model = (msl_cpr_float_t *)calloc(1, sizeof(*model));
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  model->ahead = 4 / model->geom.sub_blocks;
  return model;
}

void msl_cpr_float_destroy(msl_cpr_float_t *model) { free(model); }

/* Covariance terms of one symbol, with the inner-ring lift but no masks or rounding */
static void cprf_terms(const msl_cpr_float_t *model, int fmt, double u, double v, double *p_term,
                       double *q_term) {
  double scale = (double)(1 << (10 - model->geom.cpr_w));
  double limit = model->geom.cpr_w == 9 ? cprf_limit9[fmt] : cprf_limit9[fmt] / 2.0;
  double tu = u / scale, tv = v / scale;
  double big = fabs(tu) > fabs(tv) ? fabs(tu) : fabs(tv);
  double small = fabs(tu) > fabs(tv) ? fabs(tv) : fabs(tu);
  double zr, zi;
  if (big + small / 2.0 < limit) {
    double top = (double)(1 << (model->geom.cpr_w - 1));
    tu = fmin(fmax(tu * (double)(1 << cprf_shift[fmt]), -top), top);
    tv = fmin(fmax(tv * (double)(1 << cprf_shift[fmt]), -top), top);
  }
  zr = (tu * tu - tv * tv) / 4.0;
  zi = tu * tv / 2.0;
  *p_term = zr * zr - zi * zi;
  *q_term = 2.0 * zr * zi;
}

static const cprf_block_t *cprf_block(const msl_cpr_float_t *model, long long index) {
  static cprf_block_t empty;
  if (index < 0 || index > model->count) return &empty;
  return &model->ring[index % CPRF_RING];
}

int msl_cpr_float_block(msl_cpr_float_t *model, int fmt, int window, int valid, int epoch,
                        const double *x, const double *y, double *x_out, double *y_out,
                        double *phase_out) {
  int p = model->geom.p;
  int subs = model->geom.sub_blocks;
  cprf_block_t *blk = &model->ring[model->count % CPRF_RING];
  long long index;
  const cprf_block_t *cur;
  int pol, j, lane;

  /* Store the block and its sub-block sums */
  memset(blk, 0, sizeof(*blk));
  blk->valid = valid;
  blk->epoch = epoch;
  blk->fmt = fmt;
  blk->window = window;
  memcpy(blk->x, x, sizeof(double) * 2 * p);
  memcpy(blk->y, y, sizeof(double) * 2 * p);
  for (pol = 0; pol < 2; pol++) {
    const double *bus = pol ? y : x;
    for (j = 0; j < subs; j++) {
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++) {
        double pt, qt;
        cprf_terms(model, fmt, bus[2 * lane], bus[2 * lane + 1], &pt, &qt);
        blk->psum[pol][j] += pt;
        blk->qsum[pol][j] += qt;
      }
    }
  }
  index = model->count - model->ahead;
  if (index < 0) {
    model->count++;
    return 0;
  }

  /* Window, angle, unwrap and derotation of the block whose window is complete */
  cur = cprf_block(model, index);
  for (pol = 0; pol < 2; pol++) {
    const double *bus = pol ? cur->y : cur->x;
    double *dst = pol ? y_out : x_out;
    double raw_prev = model->unwrap_raw[pol];
    int quad = model->unwrap_quad[pol];
    for (j = 0; j < subs; j++) {
      long long global = index * subs + j;
      int before = (cur->window - 1) >> 1, after = cur->window >> 1;
      double sum_x = 0, sum_y = 0, raw, diff, phase, c, s;
      long long i;
      for (i = global - before; i <= global + after; i++) {
        const cprf_block_t *member;
        if (i < 0) continue;
        member = cprf_block(model, i / subs);
        if (member->epoch != cur->epoch || member->valid != cur->valid) continue;
        sum_x += member->psum[pol][i % subs];
        sum_y += member->qsum[pol][i % subs];
      }

      /* Raw phase in turns, a quarter of the axis angle */
      raw = atan2(sum_y, sum_x) / CPRF_TURN / 4.0;
      diff = raw - raw_prev;
      if (diff >= 0.125)
        quad = (quad + 3) & 3;
      else if (diff < -0.125)
        quad = (quad + 1) & 3;
      raw_prev = raw;
      phase = raw + 0.125 + 0.25 * quad;
      if (j == 0 && phase_out) phase_out[pol] = phase;
      c = cos(CPRF_TURN * phase);
      s = sin(CPRF_TURN * phase);
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++) {
        double u = bus[2 * lane], v = bus[2 * lane + 1];
        dst[2 * lane] = u * c + v * s;
        dst[2 * lane + 1] = v * c - u * s;
      }
    }
    if (cur->valid) {
      model->unwrap_raw[pol] = raw_prev;
      model->unwrap_quad[pol] = quad;
    }
  }
  model->count++;
  return 1;
}
