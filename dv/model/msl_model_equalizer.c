/* Adaptive equalizer model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define EQ_LATENCY 8
#define EQ_RING 128
#define EQ_SPAN (2 * MSL_G + MSL_TAPS_MAX)
#define EQ_PIN_SHIFT 5

typedef struct {
  int live;
  int mode;
  int mu;
  int x[2 * EQ_SPAN];
  int y[2 * EQ_SPAN];
  int ex[2 * MSL_G];
  int ey[2 * MSL_G];
} eq_update_t;

typedef struct {
  int x[2 * MSL_P_MAX];
  int y[2 * MSL_P_MAX];
  int tag;
} eq_slot_t;

struct msl_equalizer_model {
  msl_geom_t geom;
  int taps;
  int err_latency;

  /* Tap accumulators, [fir][tap][part], fir 0 xx, 1 xy, 2 yx, 3 yy */
  int64_t acc[4][MSL_TAPS_MAX][2];
  uint32_t snapshot[4 * MSL_TAPS_MAX];
  uint32_t rdata;
  int since_reset;

  int fmt;
  int mu_cma;
  int mu_rde;
  int mu_dd;

  int hist[2][2 * MSL_TAPS_MAX];
  long long cycle;
  eq_slot_t slot[EQ_RING];
  eq_update_t update[EQ_RING];
};

static const int64_t cma_radius[4] = {32768, 54067, 60365, 92800};
static const int cma_shift[4] = {4, 4, 4, 6};

/* Tap gain at a format change, [old][new], 1.0 is 16384 */
static const int64_t fmt_gain[4][4] = {{16384, 18318, 19429, 23463},
                                       {14654, 16384, 17378, 20986},
                                       {13816, 15447, 16384, 19786},
                                       {11441, 12791, 13567, 16384}};
static const int64_t rde_rings[4][9] = {
    {32768},
    {8192, 40960, 73728},
    {4608, 23040, 41472, 59904, 78336},
    {3200, 16000, 28800, 41600, 54400, 80000, 92800, 118400, 156800}};
static const int64_t rde_thresholds[4][8] = {
    {0},
    {24576, 57344},
    {13824, 32256, 50688, 69120},
    {9600, 22400, 35200, 48000, 67200, 86400, 105600, 137600}};
static const int rde_count[4] = {1, 3, 5, 9};

static int eq_ring(long long cycle) { return (int)(((cycle % EQ_RING) + EQ_RING) % EQ_RING); }

static void eq_start_taps(msl_equalizer_model_t *m) {
  int centre = (m->taps - 1) / 2;
  memset(m->acc, 0, sizeof(m->acc));
  m->acc[0][centre][0] = (int64_t)1 << 30;
  m->acc[3][centre][0] = (int64_t)1 << 30;
}

static void eq_cancel_updates(msl_equalizer_model_t *m) {
  int k;
  for (k = 0; k < EQ_RING; k++) m->update[k].live = 0;
}

msl_equalizer_model_t *msl_equalizer_create(int p) {
  msl_equalizer_model_t *m = (msl_equalizer_model_t *)calloc(1, sizeof(msl_equalizer_model_t));
  if (!m) return NULL;
  if (msl_geom_init(&m->geom, p) != 0) {
    free(m);
    return NULL;
  }
  m->taps = m->geom.eq_taps;

  /* L_FRQ + L_CPR_ERR as msl_defs.vh gives them, override with msl_equalizer_set_err_latency */
  m->err_latency = 4 + 31 + 4 / m->geom.sub_blocks;
  eq_start_taps(m);
  return m;
}

void msl_equalizer_destroy(msl_equalizer_model_t *m) { free(m); }

void msl_equalizer_set_err_latency(msl_equalizer_model_t *m, int cycles) { m->err_latency = cycles; }

void msl_equalizer_peek(const msl_equalizer_model_t *m, int rst_n, msl_equalizer_out_t *out) {
  const eq_slot_t *slot = &m->slot[eq_ring(m->cycle - EQ_LATENCY)];
  int words = 2 * m->geom.p;
  if (!rst_n) {
    memset(out->eq_x, 0, words * sizeof(int));
    memset(out->eq_y, 0, words * sizeof(int));
    out->eq_tag = 0;
    out->eq_tap_rdata = 0;
    return;
  }
  memcpy(out->eq_x, slot->x, words * sizeof(int));
  memcpy(out->eq_y, slot->y, words * sizeof(int));
  out->eq_tag = slot->tag;
  out->eq_tap_rdata = (m->since_reset < EQ_LATENCY) ? 0 : m->rdata;
}

static int eq_tap(const msl_equalizer_model_t *m, int fir, int tap, int part) {
  return (int)(m->acc[fir][tap][part] >> 16);
}

static void eq_reset(msl_equalizer_model_t *m) {
  eq_start_taps(m);
  memset(m->snapshot, 0, sizeof(m->snapshot));
  m->rdata = 0;
  m->since_reset = 0;
  m->fmt = 0;
  m->mu_cma = MSL_CFG_EQ_MU_CMA_RESET;
  m->mu_rde = MSL_CFG_EQ_MU_RDE_RESET;
  m->mu_dd = MSL_CFG_EQ_MU_DD_RESET;
  memset(m->hist, 0, sizeof(m->hist));
  memset(m->slot, 0, sizeof(m->slot));
  eq_cancel_updates(m);
}

/* Turn of the pin, +1 while the square of the centre determinant has a non-negative angle. Each
   product drops two bits so that every add of the hardware stays within 32 bits. */
static int eq_pin_turn(const msl_equalizer_model_t *m) {
  int c = (m->taps - 1) / 2;
  int64_t xx_r = eq_tap(m, 0, c, 0), xx_i = eq_tap(m, 0, c, 1);
  int64_t xy_r = eq_tap(m, 1, c, 0), xy_i = eq_tap(m, 1, c, 1);
  int64_t yx_r = eq_tap(m, 2, c, 0), yx_i = eq_tap(m, 2, c, 1);
  int64_t yy_r = eq_tap(m, 3, c, 0), yy_i = eq_tap(m, 3, c, 1);
  int64_t det_r = ((xx_r * yy_r) >> 2) - ((xx_i * yy_i) >> 2) - (((xy_r * yx_r) >> 2) - ((xy_i * yx_i) >> 2));
  int64_t det_i = ((xx_r * yy_i) >> 2) + ((xx_i * yy_r) >> 2) - (((xy_r * yx_i) >> 2) + ((xy_i * yx_r) >> 2));
  return ((det_r >= 0) == (det_i >= 0)) ? 1 : -1;
}

/* Pin error of one output symbol, a small quarter-turn copy of it */
static void eq_pin_error(int turn, const int *z, int *e) {
  e[0] = -turn * (int)msl_shr_floor(z[1], EQ_PIN_SHIFT);
  e[1] = turn * (int)msl_shr_floor(z[0], EQ_PIN_SHIFT);
}

/* Radius error of one output symbol */
static void eq_radius_error(int mode, int fmt, const int *z, int *e) {
  int64_t r2 = (int64_t)z[0] * z[0] + (int64_t)z[1] * z[1];
  int64_t radius = cma_radius[fmt], d;
  int part, shift = cma_shift[fmt];
  if (mode == MSL_EQ_MODE_RDE) {
    int ring = 0;
    while (ring < rde_count[fmt] - 1 && r2 >= rde_thresholds[fmt][ring]) ring++;
    radius = rde_rings[fmt][ring];
    shift = 4;
  }
  d = msl_sat(msl_shr_floor(r2 - radius, shift), 16);
  for (part = 0; part < 2; part++) e[part] = (int)msl_sat(msl_shr_floor(z[part] * d, 11), 12);
}

/* Scale every tap by gain / 2^14, which drops the fraction below the tap */
static void eq_scale_taps(msl_equalizer_model_t *m, int64_t gain) {
  int fir, t, part;
  for (fir = 0; fir < 4; fir++)
    for (t = 0; t < m->taps; t++)
      for (part = 0; part < 2; part++)
        m->acc[fir][t][part] = msl_sat(((int64_t)eq_tap(m, fir, t, part) * gain) * 4, 32);
}

static void eq_apply_update(msl_equalizer_model_t *m, const eq_update_t *u) {
  int fir, t, k, part;
  for (fir = 0; fir < 4; fir++) {
    const int *err = (fir < 2) ? u->ex : u->ey;
    const int *smp = (fir & 1) ? u->y : u->x;
    for (t = 0; t < m->taps; t++) {
      int64_t g[2] = {0, 0};
      for (k = 0; k < MSL_G; k++) {
        /* Sample 2k + 1 - t, stored from index 2 - T */
        int at = 2 * k + 1 - t + (m->taps - 2);
        int64_t er = err[2 * k], ei = err[2 * k + 1];
        int64_t xr = smp[2 * at], xi = smp[2 * at + 1];
        g[0] += er * xr + ei * xi;
        g[1] += ei * xr - er * xi;
      }
      for (part = 0; part < 2; part++) {
        int shift = 12 - u->mu;
        int64_t delta = shift >= 0 ? g[part] * ((int64_t)1 << shift) : msl_shr_floor(g[part], -shift);
        delta = msl_sat(delta, 32);
        m->acc[fir][t][part] = msl_sat(m->acc[fir][t][part] - delta, 32);
      }
    }
  }
}

void msl_equalizer_step(msl_equalizer_model_t *m, const msl_equalizer_in_t *in,
                        msl_equalizer_out_t *out) {
  const int taps = m->taps, s = m->geom.s, p = m->geom.p;
  const int before = taps - 2;
  long long c = m->cycle;
  eq_slot_t *slot = &m->slot[eq_ring(c)];
  int smp[2][2 * (MSL_TAPS_MAX + MSL_S_MAX)];
  int pol, k, t, fir, mode, addr;
  int64_t gain;
  eq_update_t *apply;

  msl_equalizer_peek(m, in->rst_n, out);

  if (!in->rst_n) {
    eq_reset(m);
    m->cycle++;
    return;
  }
  if (m->since_reset < EQ_LATENCY) m->since_reset++;

  /* Rescale after the block before a commit block, so the commit block sees the new gain */
  gain = 0;
  if ((in->cdc_tag >> MSL_TAG_PRE) & 1) {
    int fmt = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FMT_LSB, 2);
    if (fmt != m->fmt) gain = fmt_gain[m->fmt][fmt];
  }

  /* Load the settings with a commit block */
  if ((in->cdc_tag >> MSL_TAG_COMMIT) & 1) {
    m->fmt = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FMT_LSB, 2);
    m->mu_cma = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_EQ_MU_CMA_LSB, 4);
    m->mu_rde = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_EQ_MU_RDE_LSB, 4);
    m->mu_dd = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_EQ_MU_DD_LSB, 4);
  }

  /* Samples from 2 - T to S - 1 */
  for (pol = 0; pol < 2; pol++) {
    const int *cur = pol ? in->cdc_y : in->cdc_x;
    memcpy(smp[pol], m->hist[pol], 2 * before * sizeof(int));
    memcpy(smp[pol] + 2 * before, cur, 2 * s * sizeof(int));
    memcpy(m->hist[pol], smp[pol] + 2 * s, 2 * before * sizeof(int));
  }

  /* Filter with the taps held in this cycle */
  for (k = 0; k < p; k++) {
    int64_t a[2][2] = {{0, 0}, {0, 0}};
    for (t = 0; t < taps; t++) {
      int at = 2 * k + 1 - t + before;
      for (fir = 0; fir < 4; fir++) {
        int64_t hr = eq_tap(m, fir, t, 0), hi = eq_tap(m, fir, t, 1);
        int64_t xr = smp[fir & 1][2 * at], xi = smp[fir & 1][2 * at + 1];
        a[fir >> 1][0] += hr * xr - hi * xi;
        a[fir >> 1][1] += hr * xi + hi * xr;
      }
    }
    for (pol = 0; pol < 2; pol++) {
      int *dest = pol ? slot->y : slot->x;
      dest[2 * k] = (int)msl_sat(msl_shr_half_up(a[pol][0], 14), 10);
      dest[2 * k + 1] = (int)msl_sat(msl_shr_half_up(a[pol][1], 14), 10);
    }
  }
  slot->tag = in->cdc_tag & ((1 << MSL_W_TAG) - 1);

  /* Snapshot readback, then a new snapshot of the taps of this cycle */
  addr = in->reg_eq_tap_addr & 63;
  m->rdata = (addr < 4 * taps) ? m->snapshot[addr] : 0;
  if (in->reg_eq_snap) {
    for (fir = 0; fir < 4; fir++)
      for (t = 0; t < taps; t++)
        m->snapshot[fir * taps + t] = ((uint32_t)(eq_tap(m, fir, t, 1) & 0xffff) << 16) |
                                      (uint32_t)(eq_tap(m, fir, t, 0) & 0xffff);
  }

  /* Open an update for this block */
  mode = in->seq_eq_mode & 3;
  {
    eq_update_t *u = &m->update[eq_ring(c)];
    u->live = ((in->cdc_tag >> MSL_TAG_VALID) & 1) && mode != MSL_EQ_MODE_HOLD;
    u->mode = mode;
    u->mu = mode == MSL_EQ_MODE_CMA ? m->mu_cma : (mode == MSL_EQ_MODE_RDE ? m->mu_rde : m->mu_dd);
    memcpy(u->x, smp[0], 2 * (2 * MSL_G + before) * sizeof(int));
    memcpy(u->y, smp[1], 2 * (2 * MSL_G + before) * sizeof(int));
    if (mode == MSL_EQ_MODE_CMA || mode == MSL_EQ_MODE_RDE) {
      for (k = 0; k < MSL_G; k++) {
        eq_radius_error(mode, m->fmt, &slot->x[2 * k], &u->ex[2 * k]);
        eq_radius_error(mode, m->fmt, &slot->y[2 * k], &u->ey[2 * k]);
      }
    } else if (mode == MSL_EQ_MODE_DD) {
      int turn = eq_pin_turn(m);
      for (k = 0; k < MSL_G; k++) {
        eq_pin_error(turn, &slot->x[2 * k], &u->ex[2 * k]);
        eq_pin_error(turn, &slot->y[2 * k], &u->ey[2 * k]);
      }
    }
  }

  /* Decision-directed error of the block that left the equalizer err_latency cycles ago */
  {
    eq_update_t *u = &m->update[eq_ring(c - EQ_LATENCY - m->err_latency)];
    if (u->live && u->mode == MSL_EQ_MODE_DD) {
      for (k = 0; k < 2 * MSL_G; k++) {
        int64_t ex = msl_wrap(in->cpr_err_x[k], MSL_W_ERR) + u->ex[k];
        int64_t ey = msl_wrap(in->cpr_err_y[k], MSL_W_ERR) + u->ey[k];
        u->ex[k] = in->cpr_err_valid ? (int)msl_sat(ex, MSL_W_ERR) : 0;
        u->ey[k] = in->cpr_err_valid ? (int)msl_sat(ey, MSL_W_ERR) : 0;
      }
    }
  }

  /* Apply an update, or a start, swap or format gain that cancels every update */
  if (in->seq_eq_init || in->seq_eq_swap || gain) {
    eq_cancel_updates(m);
    if (in->seq_eq_init) {
      eq_start_taps(m);
    } else if (in->seq_eq_swap) {
      for (t = 0; t < taps; t++) {
        for (k = 0; k < 2; k++) {
          int64_t keep = m->acc[0][t][k];
          m->acc[0][t][k] = m->acc[2][t][k];
          m->acc[2][t][k] = keep;
          keep = m->acc[1][t][k];
          m->acc[1][t][k] = m->acc[3][t][k];
          m->acc[3][t][k] = keep;
        }
      }
    }
    if (!in->seq_eq_init && gain) eq_scale_taps(m, gain);
  } else {
    apply = &m->update[eq_ring(c - EQ_LATENCY - m->err_latency - 8)];
    if (apply->live) eq_apply_update(m, apply);
    apply->live = 0;
  }
  m->cycle++;
}

#ifndef MSL_MODEL_NO_DPI
#include "msl_model_dpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void *msl_equalizer_model_new(int p) { return msl_equalizer_create(p); }

void msl_equalizer_model_set_err_latency(void *handle, int cycles) {
  msl_equalizer_set_err_latency((msl_equalizer_model_t *)handle, cycles);
}

void msl_equalizer_model_step(void *handle, int rst_n, const svOpenArrayHandle cdc_x,
                              const svOpenArrayHandle cdc_y, int cdc_tag,
                              const svBitVecVal *reg_stg_cfg, int seq_eq_mode, int seq_eq_init,
                              int seq_eq_swap, const svOpenArrayHandle cpr_err_x,
                              const svOpenArrayHandle cpr_err_y, int cpr_err_valid,
                              int reg_eq_snap, int reg_eq_tap_addr, int *eq_tap_rdata,
                              const svOpenArrayHandle eq_x, const svOpenArrayHandle eq_y,
                              int *eq_tag) {
  msl_equalizer_model_t *m = (msl_equalizer_model_t *)handle;
  static msl_equalizer_in_t in;
  static msl_equalizer_out_t out;

  in.rst_n = rst_n;
  msl_dpi_get_ints(cdc_x, in.cdc_x, 2 * m->geom.s);
  msl_dpi_get_ints(cdc_y, in.cdc_y, 2 * m->geom.s);
  in.cdc_tag = cdc_tag;
  msl_dpi_get_cfg(reg_stg_cfg, in.reg_stg_cfg);
  in.seq_eq_mode = seq_eq_mode;
  in.seq_eq_init = seq_eq_init;
  in.seq_eq_swap = seq_eq_swap;
  msl_dpi_get_ints(cpr_err_x, in.cpr_err_x, 2 * MSL_G);
  msl_dpi_get_ints(cpr_err_y, in.cpr_err_y, 2 * MSL_G);
  in.cpr_err_valid = cpr_err_valid;
  in.reg_eq_snap = reg_eq_snap;
  in.reg_eq_tap_addr = reg_eq_tap_addr;
  msl_equalizer_step(m, &in, &out);

  *eq_tap_rdata = (int)out.eq_tap_rdata;
  msl_dpi_put_ints(eq_x, out.eq_x, 2 * m->geom.p);
  msl_dpi_put_ints(eq_y, out.eq_y, 2 * m->geom.p);
  *eq_tag = out.eq_tag;
}

void msl_equalizer_model_free(void *handle) { msl_equalizer_destroy((msl_equalizer_model_t *)handle); }

#ifdef __cplusplus
}
#endif
#endif
