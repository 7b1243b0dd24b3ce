/* Carrier phase recovery, floating-point twin */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define CPRF_RING 32
#define CPRF_STAGES 3
#define CPRF_SUBS (MSL_P_MAX / MSL_SUB_LEN)
#define CPRF_TURN (2.0 * 3.14159265358979323846)
#define CPRF_REACH (8127.0 / 65536.0)
#define CPRF_SPREAD (4096.0 / 65536.0)

typedef struct {
  int valid;
  int epoch;
  int fmt;
  int window;
  double x[2 * MSL_P_MAX];
  double y[2 * MSL_P_MAX];
  double psum[2][CPRF_SUBS];
  double qsum[2][CPRF_SUBS];
  double phase[CPRF_STAGES][2][CPRF_SUBS];
  double out[CPRF_STAGES][2][2 * MSL_P_MAX];
  double corr_re[CPRF_STAGES - 1][2][CPRF_SUBS];
  double corr_im[CPRF_STAGES - 1][2][CPRF_SUBS];
} cprf_block_t;

struct msl_cpr_float {
  msl_geom_t geom;
  int ahead;
  int passes;
  int shift[4];
  int limit9[4];
  long long count;
  long long last;
  double unwrap_raw[2];
  int unwrap_quad[2];
  cprf_block_t ring[CPRF_RING];
};

static const int cprf_shift[4] = {1, 1, 3, 1};
static const int cprf_limit9[4] = {0, 64, 56, 48};
static const int cprf_grid[4] = {MSL_GRID_QPSK, MSL_GRID_QAM16, MSL_GRID_QAM32, MSL_GRID_QAM64};
static const int cprf_largest[4] = {1, 3, 5, 7};

msl_cpr_float_t *msl_cpr_float_create(int p) {
  msl_cpr_float_t *model = (msl_cpr_float_t *)calloc(1, sizeof(*model));
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  model->ahead = 4 / model->geom.sub_blocks;
  model->passes = CPRF_STAGES - 1;
  memcpy(model->shift, cprf_shift, sizeof(model->shift));
  memcpy(model->limit9, cprf_limit9, sizeof(model->limit9));
  model->last = -1;
  return model;
}

void msl_cpr_float_destroy(msl_cpr_float_t *model) { free(model); }

int msl_cpr_float_delay(const msl_cpr_float_t *model) { return CPRF_STAGES * model->ahead; }

void msl_cpr_float_set_passes(msl_cpr_float_t *model, int passes) {
  model->passes = passes < 0 ? 0 : (passes > CPRF_STAGES - 1 ? CPRF_STAGES - 1 : passes);
}

void msl_cpr_float_set_lift(msl_cpr_float_t *model, int fmt, int shift, int limit9) {
  model->shift[fmt & 3] = shift;
  model->limit9[fmt & 3] = limit9;
}

/* Estimator input of one part, the symbol scaled to CPR_W bits without truncation or masks */
static double cprf_input(const msl_cpr_float_t *model, double u) {
  return u / (double)(1 << (10 - model->geom.cpr_w));
}

/* Covariance terms of one symbol, with the inner-ring lift but no masks or rounding */
static void cprf_terms(const msl_cpr_float_t *model, int fmt, double u, double v, double *p_term,
                       double *q_term) {
  double limit = model->geom.cpr_w == 9 ? model->limit9[fmt] : model->limit9[fmt] / 2.0;
  double tu = cprf_input(model, u), tv = cprf_input(model, v);
  double big = fabs(tu) > fabs(tv) ? fabs(tu) : fabs(tv);
  double small = fabs(tu) > fabs(tv) ? fabs(tv) : fabs(tu);
  double zr, zi;

  /* Lift the inner ring, unclamped */
  if (big + small / 2.0 < limit) {
    tu *= (double)(1 << model->shift[fmt]);
    tv *= (double)(1 << model->shift[fmt]);
  }
  zr = (tu * tu - tv * tv) / 4.0;
  zi = tu * tv / 2.0;
  *p_term = zr * zr - zi * zi;
  *q_term = 2.0 * zr * zi;
}

/* Decision coordinate of one part, a value on a threshold going up */
static int cprf_coord(int fmt, double value) {
  int largest = cprf_largest[fmt];
  int n = 2 * (int)floor(value / (2.0 * cprf_grid[fmt])) + 1;
  if (n > largest) n = largest;
  if (n < -largest) n = -largest;
  return n;
}

static void cprf_decide(int fmt, double re, double im, int *n_re, int *n_im) {
  *n_re = cprf_coord(fmt, re);
  *n_im = cprf_coord(fmt, im);

  /* Move a missing 32QAM corner to the nearer point */
  if (fmt == MSL_FMT_QAM32 && abs(*n_re) == 5 && abs(*n_im) == 5) {
    if (fabs(re) >= fabs(im))
      *n_im = *n_im > 0 ? 3 : -3;
    else
      *n_re = *n_re > 0 ? 3 : -3;
  }
}

static cprf_block_t *cprf_block(msl_cpr_float_t *model, long long index) {
  static cprf_block_t empty;
  if (index < 0 || index > model->count) return &empty;
  return &model->ring[index % CPRF_RING];
}

static void cprf_derotate(const double *bus, double *dst, int from, int to, double phase) {
  double c = cos(CPRF_TURN * phase), s = sin(CPRF_TURN * phase);
  int lane;
  for (lane = from; lane < to; lane++) {
    double u = bus[2 * lane], v = bus[2 * lane + 1];
    dst[2 * lane] = u * c + v * s;
    dst[2 * lane + 1] = v * c - u * s;
  }
}

/* Correlate each sub-block's input with the decisions on its stage output, in the input frame */
static void cprf_correlate(msl_cpr_float_t *model, cprf_block_t *blk, int stage) {
  int pol, j, lane;
  for (pol = 0; pol < 2; pol++) {
    const double *bus = pol ? blk->y : blk->x;
    const double *out = blk->out[stage][pol];
    for (j = 0; j < model->geom.sub_blocks; j++) {
      double sum_re = 0.0, sum_im = 0.0;
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++) {
        double tr = cprf_input(model, bus[2 * lane]), ti = cprf_input(model, bus[2 * lane + 1]);
        int n_re, n_im;
        cprf_decide(blk->fmt, out[2 * lane], out[2 * lane + 1], &n_re, &n_im);
        sum_re += tr * n_re + ti * n_im;
        sum_im += ti * n_re - tr * n_im;
      }
      blk->corr_re[stage][pol][j] = sum_re;
      blk->corr_im[stage][pol][j] = sum_im;
    }
  }
}

/* Window sum of a per-sub-block quantity, cut to the sub-blocks of the same epoch and validity. A
   refinement window also drops a sub-block whose phase before the pass is a quarter quadrant or more
   from that of the centre, so that a window across an unwrap slip does not split the difference. */
static void cprf_window(msl_cpr_float_t *model, long long index, int j, int pol, int kind,
                        double *sum_x, double *sum_y) {
  int subs = model->geom.sub_blocks;
  const cprf_block_t *cur = cprf_block(model, index);
  long long global = index * subs + j, i;
  int before = (cur->window - 1) >> 1, after = cur->window >> 1;
  *sum_x = 0.0;
  *sum_y = 0.0;
  for (i = global - before; i <= global + after; i++) {
    const cprf_block_t *member;
    if (i < 0) continue;
    member = cprf_block(model, i / subs);
    if (member->epoch != cur->epoch || member->valid != cur->valid) continue;
    if (kind >= 0) {
      double spread = member->phase[kind][pol][i % subs] - cur->phase[kind][pol][j];
      spread -= floor(spread + 0.5);
      if (fabs(spread) >= CPRF_SPREAD) continue;
    }
    if (kind < 0) {
      *sum_x += member->psum[pol][i % subs];
      *sum_y += member->qsum[pol][i % subs];
    } else {
      *sum_x += member->corr_re[kind][pol][i % subs];
      *sum_y += member->corr_im[kind][pol][i % subs];
    }
  }
}

/* Principal-component phase, unwrap and first derotation of one block */
static void cprf_pcpe(msl_cpr_float_t *model, long long index) {
  cprf_block_t *cur = cprf_block(model, index);
  int pol, j;
  for (pol = 0; pol < 2; pol++) {
    const double *bus = pol ? cur->y : cur->x;
    double raw_prev = model->unwrap_raw[pol];
    int quad = model->unwrap_quad[pol];
    for (j = 0; j < model->geom.sub_blocks; j++) {
      double sum_x, sum_y, raw, diff;
      cprf_window(model, index, j, pol, -1, &sum_x, &sum_y);

      /* Raw phase in turns, a quarter of the axis angle */
      raw = atan2(sum_y, sum_x) / CPRF_TURN / 4.0;
      diff = raw - raw_prev;
      if (diff >= 0.125)
        quad = (quad + 3) & 3;
      else if (diff < -0.125)
        quad = (quad + 1) & 3;
      raw_prev = raw;
      cur->phase[0][pol][j] = raw + 0.125 + 0.25 * quad;
      cprf_derotate(bus, cur->out[0][pol], MSL_SUB_LEN * j, MSL_SUB_LEN * (j + 1), cur->phase[0][pol][j]);
    }
    if (cur->valid) {
      model->unwrap_raw[pol] = raw_prev;
      model->unwrap_quad[pol] = quad;
    }
  }
  cprf_correlate(model, cur, 0);
}

/* One decision-directed pass, its correction measured from the PCPE phase */
static void cprf_refine(msl_cpr_float_t *model, long long index, int stage) {
  cprf_block_t *cur = cprf_block(model, index);
  int on = cur->fmt >= MSL_FMT_QAM32 && stage <= model->passes;
  int pol, j;
  for (pol = 0; pol < 2; pol++) {
    const double *bus = pol ? cur->y : cur->x;
    for (j = 0; j < model->geom.sub_blocks; j++) {
      double base = cur->phase[0][pol][j], sum_x, sum_y, error, correction = 0.0;
      if (!on) {
        cur->phase[stage][pol][j] = cur->phase[stage - 1][pol][j];
        continue;
      }
      cprf_window(model, index, j, pol, stage - 1, &sum_x, &sum_y);
      if (sum_x != 0.0 || sum_y != 0.0) {
        error = atan2(sum_y, sum_x) / CPRF_TURN - base;
        error -= floor(error + 0.5);
        correction = fmin(fmax(error, -CPRF_REACH), CPRF_REACH);
      }
      cur->phase[stage][pol][j] = base + correction;
    }
    for (j = 0; j < model->geom.sub_blocks; j++)
      cprf_derotate(bus, cur->out[stage][pol], MSL_SUB_LEN * j, MSL_SUB_LEN * (j + 1),
                    cur->phase[stage][pol][j]);
  }
  if (stage < CPRF_STAGES - 1) cprf_correlate(model, cur, stage);
}

int msl_cpr_float_block(msl_cpr_float_t *model, int fmt, int window, int valid, int epoch,
                        const double *x, const double *y, double *x_out, double *y_out,
                        double *phase_out) {
  int p = model->geom.p;
  int subs = model->geom.sub_blocks;
  cprf_block_t *blk = &model->ring[model->count % CPRF_RING];
  long long index;
  int pol, j, lane, stage;

  /* Store the block and its sub-block sums */
  memset(blk, 0, sizeof(*blk));
  blk->valid = valid;
  blk->epoch = epoch;
  blk->fmt = fmt & 3;
  blk->window = window;
  memcpy(blk->x, x, sizeof(double) * 2 * p);
  memcpy(blk->y, y, sizeof(double) * 2 * p);
  for (pol = 0; pol < 2; pol++) {
    const double *bus = pol ? y : x;
    for (j = 0; j < subs; j++) {
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++) {
        double pt, qt;
        cprf_terms(model, blk->fmt, bus[2 * lane], bus[2 * lane + 1], &pt, &qt);
        blk->psum[pol][j] += pt;
        blk->qsum[pol][j] += qt;
      }
    }
  }

  /* Run each stage on the newest block whose window it can complete */
  for (stage = 0; stage < CPRF_STAGES; stage++) {
    index = model->count - (long long)(stage + 1) * model->ahead;
    if (index < 0) break;
    if (stage == 0)
      cprf_pcpe(model, index);
    else
      cprf_refine(model, index, stage);
  }
  index = model->count - msl_cpr_float_delay(model);
  model->count++;
  if (index < 0) return 0;

  /* Show the output of the last pass */
  {
    const cprf_block_t *cur = cprf_block(model, index);
    memcpy(x_out, cur->out[CPRF_STAGES - 1][0], sizeof(double) * 2 * p);
    memcpy(y_out, cur->out[CPRF_STAGES - 1][1], sizeof(double) * 2 * p);
    if (phase_out)
      for (pol = 0; pol < 2; pol++) phase_out[pol] = cur->phase[CPRF_STAGES - 1][pol][0];
  }
  model->last = index;
  return 1;
}

void msl_cpr_float_pcpe(msl_cpr_float_t *model, double *x_out, double *y_out) {
  const cprf_block_t *cur = cprf_block(model, model->last);
  int p = model->geom.p;
  memcpy(x_out, cur->out[0][0], sizeof(double) * 2 * p);
  memcpy(y_out, cur->out[0][1], sizeof(double) * 2 * p);
}
