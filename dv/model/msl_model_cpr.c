/* Carrier phase recovery model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"
#include "msl_model_dpi.h"

#define CPR_PCPE_LATENCY 27
#define CPR_PASS_LATENCY 26
#define CPR_ERR_LATENCY 31
#define CPR_EVM_EXTRA 8
#define CPR_CORDIC_ITERATIONS 10
#define CPR_CORRECTION_MAX 8127
#define CPR_SPREAD_MAX 4096
#define CPR_RING 32
#define CPR_SUB_MAX (MSL_P_MAX / MSL_SUB_LEN)
#define CPR_QUEUE_MAX (CPR_PCPE_LATENCY + 2 * CPR_PASS_LATENCY + CPR_EVM_EXTRA)

typedef struct {
  int tag;
  int fmt;
  int window;
  int x[2 * MSL_P_MAX];
  int y[2 * MSL_P_MAX];
  int ph[MSL_G];
  int64_t psum[2][CPR_SUB_MAX];
  int64_t qsum[2][CPR_SUB_MAX];
  int phase[3][2][CPR_SUB_MAX];
  int64_t asum[2][2][CPR_SUB_MAX];
  int64_t bsum[2][2][CPR_SUB_MAX];
} cpr_block_t;

typedef struct {
  int cpr_x[2 * MSL_P_MAX];
  int cpr_y[2 * MSL_P_MAX];
  int cpr_tag;
  int cpr_phase_x;
  int cpr_phase_y;
  int pcpe_phase[2];
  int sub_phase[2][2][CPR_SUB_MAX];
  int pcpe_x[2 * MSL_P_MAX];
  int pcpe_y[2 * MSL_P_MAX];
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

int msl_cpr_latency(int p) { return CPR_PCPE_LATENCY + 2 * CPR_PASS_LATENCY + 3 * (4 / (p / MSL_SUB_LEN)); }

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

int msl_cpr_pcpe_phase(const msl_cpr_model_t *model, int pol) {
  return model->sym_out.pcpe_phase[pol & 1];
}

int msl_cpr_sub_phase(const msl_cpr_model_t *model, int stage, int pol, int j) {
  return model->sym_out.sub_phase[stage == 0 ? 0 : 1][pol & 1][j];
}

const int *msl_cpr_pcpe_symbols(const msl_cpr_model_t *model, int pol) {
  return pol ? model->sym_out.pcpe_y : model->sym_out.pcpe_x;
}

static int sat_bits(int64_t value, int bits) { return (int)msl_sat(value, bits); }

/* Truncate and mask one part to the estimator word */
static int masked_part(const msl_cpr_model_t *model, int fmt, int part) {
  int w = model->geom.cpr_w;
  int e = cpr_effective[fmt] < w ? cpr_effective[fmt] : w;
  int low = w - e;
  int most_negative = -(1 << (w - 1));
  int t = part >> (10 - w);
  t &= ~((1 << low) - 1);
  if (t == most_negative) t = most_negative + (1 << low);
  return t;
}

/* Masked and lifted estimator input of one symbol */
static void estimator_input(const msl_cpr_model_t *model, int fmt, int u_in, int v_in, int *u_out,
                            int *v_out) {
  int limit = (model->geom.cpr_w == 9) ? cpr_limit9[fmt] : cpr_limit9[fmt] / 2;
  int u = masked_part(model, fmt, u_in);
  int v = masked_part(model, fmt, v_in);
  int mag_u = u < 0 ? -u : u;
  int mag_v = v < 0 ? -v : v;
  int big = mag_u > mag_v ? mag_u : mag_v;
  int small = mag_u > mag_v ? mag_v : mag_u;

  /* Lift the inner ring, never clamped */
  if (big + (small >> 1) < limit) {
    u *= 1 << cpr_shift[fmt];
    v *= 1 << cpr_shift[fmt];
  }
  *u_out = u;
  *v_out = v;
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

static cpr_block_t *ring_block(msl_cpr_model_t *model, long long index) {
  static cpr_block_t empty;
  if (index < 0 || index > model->count) {
    memset(&empty, 0, sizeof(empty));
    return &empty;
  }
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

/* Decision coordinates of one symbol on the grid of its format */
static void decide(int fmt, int re, int im, int *n_re, int *n_im) {
  int grid = cpr_grid[fmt];
  *n_re = decide_coord(re, grid, cpr_max_coord[fmt]);
  *n_im = decide_coord(im, grid, cpr_max_coord[fmt]);

  /* Move a missing 32QAM corner to the nearer point */
  if (fmt == MSL_FMT_QAM32 && (*n_re == 5 || *n_re == -5) && (*n_im == 5 || *n_im == -5)) {
    int mag_re = re < 0 ? -re : re, mag_im = im < 0 ? -im : im;
    if (mag_re >= mag_im)
      *n_im = *n_im > 0 ? 3 : -3;
    else
      *n_re = *n_re > 0 ? 3 : -3;
  }
}

static void derotate(int u, int v, int phase, int *re, int *im) {
  int c, s;
  msl_sine_point(phase >> 6, &c, &s);
  *re = sat_bits(((int64_t)u * c + (int64_t)v * s + 8192) >> 14, 10);
  *im = sat_bits(((int64_t)v * c - (int64_t)u * s + 8192) >> 14, 10);
}

static int pass_enabled(int fmt) { return fmt == MSL_FMT_QAM32 || fmt == MSL_FMT_QAM64; }

/* Window sums of sub-block j of block index, stage 0 for the PCPE terms, 1 or 2 for a pass */
static void window_sums(msl_cpr_model_t *model, long long index, int j, int pol, int stage,
                        int64_t *sum_x, int64_t *sum_y) {
  int subs = model->geom.sub_blocks;
  const cpr_block_t *blk = ring_block(model, index);
  int valid = (blk->tag >> MSL_TAG_VALID) & 1;
  int epoch = (blk->tag >> MSL_TAG_EPOCH) & 1;
  int n = blk->window;
  int before = (n - 1) >> 1, after = n >> 1;
  long long global = index * subs + j;
  long long i;

  *sum_x = 0;
  *sum_y = 0;
  for (i = global - before; i <= global + after; i++) {
    const cpr_block_t *member;
    int slot;
    if (i < 0) continue;
    member = ring_block(model, i / subs);
    slot = (int)(i % subs);
    if (((member->tag >> MSL_TAG_EPOCH) & 1) != epoch) continue;
    if (((member->tag >> MSL_TAG_VALID) & 1) != valid) continue;

    /* Leave out sub-blocks a quarter quadrant or more from the centre. Across an unwrap slip
       this keeps each side on its own correction. */
    if (stage > 0) {
      int spread = (int)msl_wrap(
          (int64_t)member->phase[stage - 1][pol][slot] - blk->phase[stage - 1][pol][j], 16);
      if (spread >= CPR_SPREAD_MAX || spread <= -CPR_SPREAD_MAX) continue;
    }
    if (stage == 0) {
      *sum_x += member->psum[pol][slot];
      *sum_y += member->qsum[pol][slot];
    } else {
      *sum_x += member->asum[stage - 1][pol][slot];
      *sum_y += member->bsum[stage - 1][pol][slot];
    }
  }
}

/* Correlation of the inputs with the decisions after one stage, for the next pass */
static void pass_sums(msl_cpr_model_t *model, cpr_block_t *blk, int stage) {
  int enabled = pass_enabled(blk->fmt);
  int pol, j, lane;
  for (pol = 0; pol < 2; pol++) {
    const int *bus = pol ? blk->y : blk->x;
    for (j = 0; j < model->geom.sub_blocks; j++) {
      int phase = blk->phase[stage][pol][j];
      int64_t sum_a = 0, sum_b = 0;
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1) && enabled; lane++) {
        int u = bus[2 * lane], v = bus[2 * lane + 1];
        int re, im, n_re, n_im;
        int t_re = masked_part(model, blk->fmt, u);
        int t_im = masked_part(model, blk->fmt, v);
        derotate(u, v, phase, &re, &im);
        decide(blk->fmt, re, im, &n_re, &n_im);
        sum_a += t_re * n_re + t_im * n_im;
        sum_b += t_im * n_re - t_re * n_im;
      }
      blk->asum[stage][pol][j] = sum_a;
      blk->bsum[stage][pol][j] = sum_b;
    }
  }
}

/* PCPE phase, unwrapping and the equalizer error of one block */
static void cpr_pcpe(msl_cpr_model_t *model, long long index, cpr_err_t *err) {
  cpr_block_t *blk = ring_block(model, index);
  int subs = model->geom.sub_blocks;
  int valid = (blk->tag >> MSL_TAG_VALID) & 1;
  int fmt = blk->fmt;
  int pol, j, lane;

  memset(err, 0, sizeof(*err));
  err->valid = valid;

  for (pol = 0; pol < 2; pol++) {
    const int *bus = pol ? blk->y : blk->x;
    int *err_bus = pol ? err->err_y : err->err_x;
    int raw_prev = model->unwrap_raw[pol];
    int quad = model->unwrap_quad[pol];

    for (j = 0; j < subs; j++) {
      int64_t sum_x, sum_y;
      int raw, diff;

      /* Raw phase and unwrapping */
      window_sums(model, index, j, pol, 0, &sum_x, &sum_y);
      raw = msl_cordic_angle(sum_x, sum_y, CPR_CORDIC_ITERATIONS) >> 4;
      diff = raw - raw_prev;
      if (diff >= 8192)
        quad = (quad + 3) & 3;
      else if (diff < -8192)
        quad = (quad + 1) & 3;
      blk->phase[0][pol][j] = (raw + 8192 + 16384 * quad) & 0xffff;
      raw_prev = raw;
    }
    if (valid) {
      model->unwrap_raw[pol] = raw_prev;
      model->unwrap_quad[pol] = quad;
    }

    /* Error of the gradient lanes in the equalizer frame */
    for (lane = 0; lane < MSL_G && lane < model->geom.p; lane++) {
      int re, im, n_re, n_im, e_re, e_im, c, s;
      int theta = (blk->ph[lane] + blk->phase[0][pol][0]) & 0xffff;
      derotate(bus[2 * lane], bus[2 * lane + 1], blk->phase[0][pol][0], &re, &im);
      decide(fmt, re, im, &n_re, &n_im);
      e_re = re - cpr_grid[fmt] * n_re;
      e_im = im - cpr_grid[fmt] * n_im;
      msl_sine_point(theta >> 6, &c, &s);
      err_bus[2 * lane] = sat_bits(((int64_t)e_re * c - (int64_t)e_im * s + 8192) >> 14, 12);
      err_bus[2 * lane + 1] = sat_bits(((int64_t)e_re * s + (int64_t)e_im * c + 8192) >> 14, 12);
    }
  }
  pass_sums(model, blk, 0);
}

/* One refinement pass, stage 1 or 2, measured from the PCPE phase */
static void cpr_pass(msl_cpr_model_t *model, long long index, int stage) {
  cpr_block_t *blk = ring_block(model, index);
  int pol, j;
  for (pol = 0; pol < 2; pol++) {
    for (j = 0; j < model->geom.sub_blocks; j++) {
      int base = blk->phase[0][pol][j];
      int correction = 0;
      int64_t sum_x, sum_y;
      window_sums(model, index, j, pol, stage, &sum_x, &sum_y);
      if (pass_enabled(blk->fmt) && (sum_x != 0 || sum_y != 0)) {
        int angle = msl_cordic_angle(sum_x, sum_y, CPR_CORDIC_ITERATIONS);
        correction = (int)msl_wrap((int64_t)(angle >> 2) - base, 16);
        if (correction > CPR_CORRECTION_MAX) correction = CPR_CORRECTION_MAX;
        if (correction < -CPR_CORRECTION_MAX) correction = -CPR_CORRECTION_MAX;
      }
      blk->phase[stage][pol][j] = (base + correction) & 0xffff;
    }
  }
  if (stage == 1) pass_sums(model, blk, 1);
}

/* Output symbols, phase and EVM sums after the second pass */
static void cpr_output(msl_cpr_model_t *model, long long index, cpr_sym_t *sym, cpr_evm_t *evm) {
  const cpr_block_t *blk = ring_block(model, index);
  int fmt = blk->fmt;
  int pol, j, lane;

  memset(sym, 0, sizeof(*sym));
  memset(evm, 0, sizeof(*evm));
  sym->cpr_tag = blk->tag;
  evm->valid = (blk->tag >> MSL_TAG_VALID) & 1;

  for (pol = 0; pol < 2; pol++) {
    const int *bus = pol ? blk->y : blk->x;
    int *dst = pol ? sym->cpr_y : sym->cpr_x;
    uint32_t err_power = 0, ref_power = 0;

    /* Derotate by the second pass phase, and keep y0 for the testbench */
    for (j = 0; j < model->geom.sub_blocks; j++) {
      int *pcpe = pol ? sym->pcpe_y : sym->pcpe_x;
      sym->sub_phase[0][pol][j] = blk->phase[0][pol][j];
      sym->sub_phase[1][pol][j] = blk->phase[2][pol][j];
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++) {
        derotate(bus[2 * lane], bus[2 * lane + 1], blk->phase[2][pol][j], &dst[2 * lane],
                 &dst[2 * lane + 1]);
        derotate(bus[2 * lane], bus[2 * lane + 1], blk->phase[0][pol][j], &pcpe[2 * lane],
                 &pcpe[2 * lane + 1]);
      }
    }
    sym->pcpe_phase[pol] = blk->phase[0][pol][0];
    if (pol == 0)
      sym->cpr_phase_x = blk->phase[2][0][0];
    else
      sym->cpr_phase_y = blk->phase[2][1][0];

    /* EVM of the output gradient lanes */
    for (lane = 0; lane < MSL_G && lane < model->geom.p; lane++) {
      int re = dst[2 * lane], im = dst[2 * lane + 1];
      int n_re, n_im, d_re, d_im, e_re, e_im;
      decide(fmt, re, im, &n_re, &n_im);
      d_re = cpr_grid[fmt] * n_re;
      d_im = cpr_grid[fmt] * n_im;
      e_re = re - d_re;
      e_im = im - d_im;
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
  int ahead = model->ahead;
  cpr_block_t *blk;
  cpr_sym_t sym;
  cpr_err_t err;
  cpr_evm_t evm;
  int sym_len = CPR_PCPE_LATENCY + 2 * CPR_PASS_LATENCY - 1;
  int err_len = CPR_ERR_LATENCY - 1;
  int evm_len = sym_len + CPR_EVM_EXTRA;
  long long now;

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
  now = model->count;
  blk = &model->ring[now % CPR_RING];
  memset(blk, 0, sizeof(*blk));
  blk->tag = in->frq_tag;
  blk->fmt = model->fmt;
  blk->window = model->window + 1;
  memcpy(blk->x, in->frq_x, sizeof(int) * 2 * p);
  memcpy(blk->y, in->frq_y, sizeof(int) * 2 * p);
  memcpy(blk->ph, in->frq_ph, sizeof(blk->ph));
  block_sums(model, blk);

  /* Each stage runs once the window of its block is complete in the stage before */
  memset(&sym, 0, sizeof(sym));
  memset(&err, 0, sizeof(err));
  memset(&evm, 0, sizeof(evm));
  if (now >= ahead) cpr_pcpe(model, now - ahead, &err);
  if (now >= 2 * ahead) cpr_pass(model, now - 2 * ahead, 1);
  if (now >= 3 * ahead) {
    cpr_pass(model, now - 3 * ahead, 2);
    cpr_output(model, now - 3 * ahead, &sym, &evm);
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

int msl_cpr_model_pcpe_phase(void *handle, int pol) {
  return msl_cpr_pcpe_phase((const msl_cpr_model_t *)handle, pol);
}

int msl_cpr_model_sub_phase(void *handle, int stage, int pol, int j) {
  return msl_cpr_sub_phase((const msl_cpr_model_t *)handle, stage, pol, j);
}

void msl_cpr_model_pcpe_symbols(void *handle, const svOpenArrayHandle pcpe_x,
                                const svOpenArrayHandle pcpe_y) {
  const msl_cpr_model_t *model = (const msl_cpr_model_t *)handle;
  msl_dpi_put_ints(pcpe_x, msl_cpr_pcpe_symbols(model, 0), 2 * model->geom.p);
  msl_dpi_put_ints(pcpe_y, msl_cpr_pcpe_symbols(model, 1), 2 * model->geom.p);
}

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
