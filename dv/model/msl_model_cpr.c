/* Carrier phase recovery model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"
#include "msl_model_dpi.h"

#define CPR_BASE_LATENCY 27
#define CPR_ERR_EXTRA 4
#define CPR_EVM_EXTRA 8
#define CPR_CORDIC_ITERATIONS 10
#define CPR_RING 16
#define CPR_QUEUE_MAX (CPR_BASE_LATENCY + CPR_EVM_EXTRA)

typedef struct {
  int tag;
  int fmt;
  int window;
  int x[2 * MSL_P_MAX];
  int y[2 * MSL_P_MAX];
  int ph[MSL_G];
  int64_t psum[2][MSL_P_MAX / MSL_SUB_LEN];
  int64_t qsum[2][MSL_P_MAX / MSL_SUB_LEN];
} cpr_block_t;

typedef struct {
  int cpr_x[2 * MSL_P_MAX];
  int cpr_y[2 * MSL_P_MAX];
  int cpr_tag;
  int cpr_phase_x;
  int cpr_phase_y;
} cpr_sym_t;

typedef struct {
  int err_x[2 * MSL_G];
  int err_y[2 * MSL_G];
  int valid;
} cpr_err_t;

typedef struct {
  uint32_t err_x, err_y, ref_x, ref_y;
  int valid;
} cpr_evm_t;

struct msl_cpr_model {
  msl_geom_t geom;
  int ahead;
  int fmt;
  int window;
  cpr_block_t ring[CPR_RING];
  long long count;
  int unwrap_raw[2];
  int unwrap_quad[2];
  cpr_sym_t sym_queue[CPR_QUEUE_MAX];
  cpr_err_t err_queue[CPR_QUEUE_MAX];
  cpr_evm_t evm_queue[CPR_QUEUE_MAX];
  int sym_pos, err_pos, evm_pos;
  cpr_sym_t sym_out;
  cpr_err_t err_out;
  cpr_evm_t evm_out;
};

static const int cpr_effective[4] = {5, 8, 8, 9};
static const int cpr_shift[4] = {1, 1, 3, 1};
static const int cpr_limit9[4] = {0, 64, 56, 48};
static const int cpr_grid[4] = {MSL_GRID_QPSK, MSL_GRID_QAM16, MSL_GRID_QAM32, MSL_GRID_QAM64};
static const int cpr_max_coord[4] = {1, 3, 5, 7};

msl_cpr_model_t *msl_cpr_create(int p) {
  msl_cpr_model_t *model = (msl_cpr_model_t *)calloc(1, sizeof(*model));
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  model->ahead = 4 / model->geom.sub_blocks;
  return model;
}

void msl_cpr_destroy(msl_cpr_model_t *model) { free(model); }

static void cpr_reset(msl_cpr_model_t *model) {
  msl_geom_t geom = model->geom;
  int ahead = model->ahead;
  memset(model, 0, sizeof(*model));
  model->geom = geom;
  model->ahead = ahead;
}

void msl_cpr_peek(const msl_cpr_model_t *model, int rst_n, msl_cpr_out_t *out) {
  memset(out, 0, sizeof(*out));
  if (!rst_n) return;
  memcpy(out->cpr_x, model->sym_out.cpr_x, sizeof(out->cpr_x));
  memcpy(out->cpr_y, model->sym_out.cpr_y, sizeof(out->cpr_y));
  out->cpr_tag = model->sym_out.cpr_tag;
  out->cpr_phase_x = model->sym_out.cpr_phase_x;
  out->cpr_phase_y = model->sym_out.cpr_phase_y;
  memcpy(out->cpr_err_x, model->err_out.err_x, sizeof(out->cpr_err_x));
  memcpy(out->cpr_err_y, model->err_out.err_y, sizeof(out->cpr_err_y));
  out->cpr_err_valid = model->err_out.valid;
  out->cpr_evm_err_x = model->evm_out.err_x;
  out->cpr_evm_err_y = model->evm_out.err_y;
  out->cpr_evm_ref_x = model->evm_out.ref_x;
  out->cpr_evm_ref_y = model->evm_out.ref_y;
  out->cpr_evm_valid = model->evm_out.valid;
}

static int sat_bits(int64_t value, int bits) { return (int)msl_sat(value, bits); }

/* Masked and scaled estimator input of one symbol */
static void estimator_input(const msl_cpr_model_t *model, int fmt, int u_in, int v_in, int *u_out,
                            int *v_out) {
  int w = model->geom.cpr_w;
  int e = cpr_effective[fmt] < w ? cpr_effective[fmt] : w;
  int low = w - e;
  int most_negative = -(1 << (w - 1));
  int limit = (w == 9) ? cpr_limit9[fmt] : cpr_limit9[fmt] / 2;
  int parts[2];
  int k, mag_u, mag_v, big, small;

  parts[0] = u_in;
  parts[1] = v_in;
  for (k = 0; k < 2; k++) {
    int t = parts[k] >> (10 - w);
    t &= ~((1 << low) - 1);
    if (t == most_negative) t = most_negative + (1 << low);
    parts[k] = t;
  }

  /* Lift the inner ring */
  mag_u = parts[0] < 0 ? -parts[0] : parts[0];
  mag_v = parts[1] < 0 ? -parts[1] : parts[1];
  big = mag_u > mag_v ? mag_u : mag_v;
  small = mag_u > mag_v ? mag_v : mag_u;
  if (big + (small >> 1) < limit) {
    int top = (1 << (w - 1)) - (1 << low);
    for (k = 0; k < 2; k++) {
      parts[k] *= 1 << cpr_shift[fmt];
      if (parts[k] > top) parts[k] = top;
      if (parts[k] < -top) parts[k] = -top;
    }
  }
  *u_out = parts[0];
  *v_out = parts[1];
}

/* Sub-block sums of the covariance terms */
static void block_sums(const msl_cpr_model_t *model, cpr_block_t *blk) {
  int sh = 4 * model->geom.cpr_w - 24;
  int pol, j, lane;
  for (pol = 0; pol < 2; pol++) {
    const int *bus = pol ? blk->y : blk->x;
    for (j = 0; j < model->geom.sub_blocks; j++) {
      int64_t sum_p = 0, sum_q = 0;
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++) {
        int u, v;
        int64_t zr, zi;
        estimator_input(model, blk->fmt, bus[2 * lane], bus[2 * lane + 1], &u, &v);
        zr = ((int64_t)u * u - (int64_t)v * v) >> 2;
        zi = ((int64_t)u * v) >> 1;
        sum_p += (zr * zr - zi * zi) >> sh;
        sum_q += (zr * zi) >> (sh - 1);
      }
      blk->psum[pol][j] = sum_p;
      blk->qsum[pol][j] = sum_q;
    }
  }
}

static const cpr_block_t *ring_block(const msl_cpr_model_t *model, long long index) {
  static cpr_block_t empty;
  if (index < 0 || index > model->count) return &empty;
  return &model->ring[index % CPR_RING];
}

static int decide_coord(int value, int grid, int max_coord) {
  int twice = 2 * grid;
  int floor_div = value >= 0 ? value / twice : -((-value + twice - 1) / twice);
  int n = 2 * floor_div + 1;
  if (n > max_coord) n = max_coord;
  if (n < -max_coord) n = -max_coord;
  return n;
}

/* Phase, derotation, decisions and error of one block */
static void cpr_decide(msl_cpr_model_t *model, long long index, cpr_sym_t *sym, cpr_err_t *err,
                       cpr_evm_t *evm) {
  const cpr_block_t *blk = ring_block(model, index);
  int subs = model->geom.sub_blocks;
  int p = model->geom.p;
  int tag = blk->tag;
  int valid = (tag >> MSL_TAG_VALID) & 1;
  int epoch = (tag >> MSL_TAG_EPOCH) & 1;
  int fmt = blk->fmt;
  int grid = cpr_grid[fmt];
  int pol, j, lane;

  memset(sym, 0, sizeof(*sym));
  memset(err, 0, sizeof(*err));
  memset(evm, 0, sizeof(*evm));
  sym->cpr_tag = tag;
  err->valid = valid;
  evm->valid = valid;

  for (pol = 0; pol < 2; pol++) {
    const int *bus = pol ? blk->y : blk->x;
    int *dst = pol ? sym->cpr_y : sym->cpr_x;
    int *err_bus = pol ? err->err_y : err->err_x;
    int raw_prev = model->unwrap_raw[pol];
    int quad = model->unwrap_quad[pol];
    int phase0 = 0;
    uint32_t err_power = 0, ref_power = 0;

    for (j = 0; j < subs; j++) {
      long long global = index * subs + j;
      int n = blk->window;
      int before = (n - 1) >> 1, after = n >> 1;
      int64_t sum_x = 0, sum_y = 0;
      long long i;
      int angle, raw, diff, phase, c, s;

      /* Window sums over sub-blocks of the same epoch and validity */
      for (i = global - before; i <= global + after; i++) {
        const cpr_block_t *member = ring_block(model, i >= 0 ? i / subs : -1);
        int member_tag = member->tag;
        if (i < 0) continue;
        if (((member_tag >> MSL_TAG_EPOCH) & 1) != epoch) continue;
        if (((member_tag >> MSL_TAG_VALID) & 1) != valid) continue;
        sum_x += member->psum[pol][i % subs];
        sum_y += member->qsum[pol][i % subs];
      }

      /* Raw phase and unwrapping */
      angle = msl_cordic_angle(sum_x, sum_y, CPR_CORDIC_ITERATIONS);
      raw = angle >> 4;
      diff = raw - raw_prev;
      if (diff >= 8192)
        quad = (quad + 3) & 3;
      else if (diff < -8192)
        quad = (quad + 1) & 3;
      phase = (raw + 8192 + 16384 * quad) & 0xffff;
      raw_prev = raw;
      if (j == 0) phase0 = phase;

      /* Derotate the sub-block */
      msl_sine_point(phase >> 6, &c, &s);
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++) {
        int u = bus[2 * lane], v = bus[2 * lane + 1];
        dst[2 * lane] = sat_bits(((int64_t)u * c + (int64_t)v * s + 8192) >> 14, 10);
        dst[2 * lane + 1] = sat_bits(((int64_t)v * c - (int64_t)u * s + 8192) >> 14, 10);
      }
    }
    if (valid) {
      model->unwrap_raw[pol] = raw_prev;
      model->unwrap_quad[pol] = quad;
    }
    if (pol == 0)
      sym->cpr_phase_x = phase0;
    else
      sym->cpr_phase_y = phase0;

    /* Decisions and error for the gradient lanes */
    for (lane = 0; lane < MSL_G && lane < p; lane++) {
      int re = dst[2 * lane], im = dst[2 * lane + 1];
      int n_re = decide_coord(re, grid, cpr_max_coord[fmt]);
      int n_im = decide_coord(im, grid, cpr_max_coord[fmt]);
      int d_re, d_im, e_re, e_im, c, s;
      int theta = (blk->ph[lane] + phase0) & 0xffff;
      if (fmt == MSL_FMT_QAM32 && (n_re == 5 || n_re == -5) && (n_im == 5 || n_im == -5)) {
        int mag_re = re < 0 ? -re : re, mag_im = im < 0 ? -im : im;
        if (mag_re >= mag_im)
          n_im = n_im > 0 ? 3 : -3;
        else
          n_re = n_re > 0 ? 3 : -3;
      }
      d_re = grid * n_re;
      d_im = grid * n_im;
      e_re = re - d_re;
      e_im = im - d_im;
      msl_sine_point(theta >> 6, &c, &s);
      err_bus[2 * lane] = sat_bits(((int64_t)e_re * c - (int64_t)e_im * s + 8192) >> 14, 12);
      err_bus[2 * lane + 1] = sat_bits(((int64_t)e_re * s + (int64_t)e_im * c + 8192) >> 14, 12);
      err_power += (uint32_t)(e_re * e_re + e_im * e_im);
      ref_power += (uint32_t)(d_re * d_re + d_im * d_im);
    }
    if (pol == 0) {
      evm->err_x = err_power;
      evm->ref_x = ref_power;
    } else {
      evm->err_y = err_power;
      evm->ref_y = ref_power;
    }
  }
}

void msl_cpr_step(msl_cpr_model_t *model, const msl_cpr_in_t *in, msl_cpr_out_t *out) {
  int p = model->geom.p;
  cpr_block_t *blk;
  cpr_sym_t sym;
  cpr_err_t err;
  cpr_evm_t evm;
  int sym_len = CPR_BASE_LATENCY - 1;
  int err_len = CPR_BASE_LATENCY + CPR_ERR_EXTRA - 1;
  int evm_len = CPR_BASE_LATENCY + CPR_EVM_EXTRA - 1;

  msl_cpr_peek(model, in->rst_n, out);
  if (!in->rst_n) {
    cpr_reset(model);
    return;
  }

  /* Settings switch with the commit block */
  if ((in->frq_tag >> MSL_TAG_COMMIT) & 1) {
    model->fmt = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FMT_LSB, 2);
    model->window = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_CPR_A_LSB, MSL_W_CPR_A);
  }

  /* Store the block with its own settings and sums */
  blk = &model->ring[model->count % CPR_RING];
  memset(blk, 0, sizeof(*blk));
  blk->tag = in->frq_tag;
  blk->fmt = model->fmt;
  blk->window = model->window + 1;
  memcpy(blk->x, in->frq_x, sizeof(int) * 2 * p);
  memcpy(blk->y, in->frq_y, sizeof(int) * 2 * p);
  memcpy(blk->ph, in->frq_ph, sizeof(blk->ph));
  block_sums(model, blk);

  /* Decide the block whose window is now complete */
  if (model->count >= model->ahead)
    cpr_decide(model, model->count - model->ahead, &sym, &err, &evm);
  else {
    memset(&sym, 0, sizeof(sym));
    memset(&err, 0, sizeof(err));
    memset(&evm, 0, sizeof(evm));
  }
  model->count++;

  /* Output delays */
  model->sym_out = model->sym_queue[model->sym_pos];
  model->sym_queue[model->sym_pos] = sym;
  model->sym_pos = (model->sym_pos + 1) % sym_len;
  model->err_out = model->err_queue[model->err_pos];
  model->err_queue[model->err_pos] = err;
  model->err_pos = (model->err_pos + 1) % err_len;
  model->evm_out = model->evm_queue[model->evm_pos];
  model->evm_queue[model->evm_pos] = evm;
  model->evm_pos = (model->evm_pos + 1) % evm_len;
}

/* DPI */
#ifdef __cplusplus
extern "C" {
#endif

void *msl_cpr_model_new(int p) { return msl_cpr_create(p); }

void msl_cpr_model_step(void *handle, int rst_n, const svOpenArrayHandle frq_x,
                        const svOpenArrayHandle frq_y, int frq_tag, const svOpenArrayHandle frq_ph,
                        const svBitVecVal *reg_stg_cfg, const svOpenArrayHandle cpr_x,
                        const svOpenArrayHandle cpr_y, int *cpr_tag,
                        const svOpenArrayHandle cpr_err_x, const svOpenArrayHandle cpr_err_y,
                        int *cpr_err_valid, int *cpr_evm_err_x, int *cpr_evm_err_y,
                        int *cpr_evm_ref_x, int *cpr_evm_ref_y, int *cpr_evm_valid,
                        int *cpr_phase_x, int *cpr_phase_y) {
  msl_cpr_model_t *model = (msl_cpr_model_t *)handle;
  msl_cpr_in_t in;
  msl_cpr_out_t out;
  int p = model->geom.p;

  in.rst_n = rst_n;
  msl_dpi_get_ints(frq_x, in.frq_x, 2 * p);
  msl_dpi_get_ints(frq_y, in.frq_y, 2 * p);
  in.frq_tag = frq_tag;
  msl_dpi_get_ints(frq_ph, in.frq_ph, MSL_G);
  msl_dpi_get_cfg(reg_stg_cfg, in.reg_stg_cfg);
  msl_cpr_step(model, &in, &out);
  msl_dpi_put_ints(cpr_x, out.cpr_x, 2 * p);
  msl_dpi_put_ints(cpr_y, out.cpr_y, 2 * p);
  *cpr_tag = out.cpr_tag;
  msl_dpi_put_ints(cpr_err_x, out.cpr_err_x, 2 * MSL_G);
  msl_dpi_put_ints(cpr_err_y, out.cpr_err_y, 2 * MSL_G);
  *cpr_err_valid = out.cpr_err_valid;
  *cpr_evm_err_x = (int)out.cpr_evm_err_x;
  *cpr_evm_err_y = (int)out.cpr_evm_err_y;
  *cpr_evm_ref_x = (int)out.cpr_evm_ref_x;
  *cpr_evm_ref_y = (int)out.cpr_evm_ref_y;
  *cpr_evm_valid = out.cpr_evm_valid;
  *cpr_phase_x = out.cpr_phase_x;
  *cpr_phase_y = out.cpr_phase_y;
}

#ifdef __cplusplus
}
#endif
