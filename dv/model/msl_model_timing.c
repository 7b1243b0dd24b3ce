/* Timing recovery model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define TIM_LATENCY 9
#define TIM_RING 16

struct msl_timing_model {
  msl_geom_t geom;
  int64_t t_min;
  int64_t t_max;

  int64_t nco;
  int64_t freq;
  int kp;
  int ki;

  /* Per-cycle history of the loop state */
  int64_t nco_after[TIM_RING];
  int64_t freq_after[TIM_RING];
  int clamped[TIM_RING];
  int loop_en_prev;
  int tag_prev;

  /* Input samples of the last four blocks, four real lanes */
  int input[4][4][MSL_S_MAX];
  int out_x[TIM_RING][2 * MSL_S_MAX];
  int out_y[TIM_RING][2 * MSL_S_MAX];

  long long cycle;
};

static int tim_ring(long long cycle) { return (int)(((cycle % TIM_RING) + TIM_RING) % TIM_RING); }

static void timing_reset(msl_timing_model_t *m) {
  m->nco = 0;
  m->freq = 0;
  m->kp = MSL_CFG_TIM_KP_RESET;
  m->ki = MSL_CFG_TIM_KI_RESET;
  memset(m->nco_after, 0, sizeof(m->nco_after));
  memset(m->freq_after, 0, sizeof(m->freq_after));
  memset(m->clamped, 0, sizeof(m->clamped));
  m->loop_en_prev = 0;
  m->tag_prev = 0;
}

msl_timing_model_t *msl_timing_create(int p) {
  msl_timing_model_t *m = (msl_timing_model_t *)calloc(1, sizeof(msl_timing_model_t));
  if (!m) return NULL;
  if (msl_geom_init(&m->geom, p) != 0) {
    free(m);
    return NULL;
  }
  m->t_min = -32 * ((int64_t)1 << 24);
  m->t_max = (int64_t)(m->geom.s + 32) * ((int64_t)1 << 24) - 1;
  timing_reset(m);
  return m;
}

void msl_timing_destroy(msl_timing_model_t *m) { free(m); }

void msl_timing_peek(const msl_timing_model_t *m, int rst_n, msl_timing_out_t *out) {
  long long c = m->cycle;
  int words = 2 * m->geom.s;
  int64_t nco = m->nco_after[tim_ring(c - 5)];
  int range_err = m->clamped[tim_ring(c - 4)];
  memcpy(out->tim_x, m->out_x[tim_ring(c - TIM_LATENCY)], words * sizeof(int));
  memcpy(out->tim_y, m->out_y[tim_ring(c - TIM_LATENCY)], words * sizeof(int));
  if (!rst_n) {
    out->tim_tag = 0;
    out->tim_freq_corr = 0;
    out->tim_range_err = 0;
    out->tim_status = 0;
    return;
  }
  out->tim_tag = m->tag_prev;
  out->tim_freq_corr = (int)msl_mask(m->freq_after[tim_ring(c - 3)] >> 12, MSL_W_FCORR);
  out->tim_range_err = range_err;
  out->tim_status = (uint32_t)((nco >> 8) & 0xffff) | ((uint32_t)msl_mask(nco >> 24, 10) << 16) |
                    ((uint32_t)range_err << 26) | ((uint32_t)m->loop_en_prev << 27);
}

/* Interpolate block t, whose successor has just arrived */
static void timing_interpolate(msl_timing_model_t *m, long long t) {
  int s = m->geom.s, lane, n;
  int64_t nco = m->nco_after[tim_ring(t - 3)];
  int delay = (int)(nco >> 24);
  int u = (int)(((nco >> 8) & 0xffff) >> 10);
  int64_t w0 = u * (u - 64), w1 = 8192 - u * (u + 64), w2 = u * (192 - u);
  int *dest_x = m->out_x[tim_ring(t)], *dest_y = m->out_y[tim_ring(t)];
  for (lane = 0; lane < 4; lane++) {
    int *dest = (lane < 2) ? dest_x : dest_y;
    for (n = 0; n < s; n++) {
      /* Sequence index relative to the start of block t - 2 */
      int base = 2 * s + n - delay;
      int64_t x_p1, x_0, x_m1, x_m2, y;
      int at[4], k;
      for (k = 0; k < 4; k++) {
        int pos = base + 1 - k;
        int block = pos / s;
        at[k] = m->input[tim_ring(t - 2 + block) & 3][lane][pos - block * s];
      }
      x_p1 = at[0];
      x_0 = at[1];
      x_m1 = at[2];
      x_m2 = at[3];
      y = w0 * (x_p1 + x_m2) + w1 * x_0 + w2 * x_m1;
      dest[2 * n + (lane & 1)] = (int)msl_sat((y + 4096) >> 13, 10);
    }
  }
}

void msl_timing_step(msl_timing_model_t *m, const msl_timing_in_t *in, msl_timing_out_t *out) {
  int s = m->geom.s, n;
  long long c = m->cycle;

  msl_timing_peek(m, in->rst_n, out);

  /* Keep the input block */
  for (n = 0; n < s; n++) {
    m->input[tim_ring(c) & 3][0][n] = in->ing_x[2 * n];
    m->input[tim_ring(c) & 3][1][n] = in->ing_x[2 * n + 1];
    m->input[tim_ring(c) & 3][2][n] = in->ing_y[2 * n];
    m->input[tim_ring(c) & 3][3][n] = in->ing_y[2 * n + 1];
  }

  if (!in->rst_n) {
    timing_reset(m);
  } else {
    int64_t ted = msl_wrap(in->cdc_ted, MSL_W_TED);
    int64_t step = 0, stepi = 0, next;
    int w = m->geom.w_tdly;
    if (in->seq_tim_apply) {
      m->kp = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_TIM_KP_LSB, MSL_W_GAIN);
      m->ki = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_TIM_KI_LSB, MSL_W_GAIN);
    }
    if (in->cdc_ted_valid && in->seq_tim_loop_en) {
      step = msl_shr_half_up(ted * 256, m->kp);
      stepi = msl_shr_half_up(ted * 4096, m->ki);
    }

    /* NCO update, 24 fraction bits. An update past a limit restarts the integer delay at zero and
       keeps the fraction. */
    if (in->reg_tim_load)
      next = msl_wrap(in->reg_tim_delay, w) * ((int64_t)1 << 24) + (int64_t)(in->reg_tim_phase & 0xffff) * 256;
    else
      next = m->nco - step + (in->seq_delay_adj_en ? msl_wrap(in->seq_delay_adj, w) * ((int64_t)1 << 24) : 0);
    m->clamped[tim_ring(c)] = (next < m->t_min || next > m->t_max);
    m->nco = m->clamped[tim_ring(c)] ? (next & (((int64_t)1 << 24) - 1)) : next;
    m->freq = msl_sat(m->freq - stepi, 36);
    m->loop_en_prev = in->seq_tim_loop_en != 0;
    m->tag_prev = in->seq_tag & ((1 << MSL_W_TAG) - 1);
  }
  m->nco_after[tim_ring(c)] = m->nco;
  m->freq_after[tim_ring(c)] = m->freq;
  if (!in->rst_n) m->clamped[tim_ring(c)] = 0;

  /* The block before this one now has its look-ahead */
  timing_interpolate(m, c - 1);
  m->cycle++;
}

#ifndef MSL_MODEL_NO_DPI
#include "msl_model_dpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void *msl_timing_model_new(int p) { return msl_timing_create(p); }

void msl_timing_model_step(void *handle, int rst_n, const svOpenArrayHandle ing_x,
                           const svOpenArrayHandle ing_y, int ing_valid,
                           const svBitVecVal *reg_stg_cfg, int seq_tim_apply, int seq_tag,
                           int seq_tim_loop_en, int seq_delay_adj, int seq_delay_adj_en,
                           int reg_tim_delay, int reg_tim_phase, int reg_tim_load, int cdc_ted,
                           int cdc_ted_valid, const svOpenArrayHandle tim_x,
                           const svOpenArrayHandle tim_y, int *tim_tag, int *tim_freq_corr,
                           int *tim_range_err, int *tim_status) {
  msl_timing_model_t *m = (msl_timing_model_t *)handle;
  static msl_timing_in_t in;
  static msl_timing_out_t out;
  int words = 2 * m->geom.s;

  in.rst_n = rst_n;
  msl_dpi_get_ints(ing_x, in.ing_x, words);
  msl_dpi_get_ints(ing_y, in.ing_y, words);
  in.ing_valid = ing_valid;
  msl_dpi_get_cfg(reg_stg_cfg, in.reg_stg_cfg);
  in.seq_tim_apply = seq_tim_apply;
  in.seq_tag = seq_tag;
  in.seq_tim_loop_en = seq_tim_loop_en;
  in.seq_delay_adj = seq_delay_adj;
  in.seq_delay_adj_en = seq_delay_adj_en;
  in.reg_tim_delay = reg_tim_delay;
  in.reg_tim_phase = reg_tim_phase;
  in.reg_tim_load = reg_tim_load;
  in.cdc_ted = cdc_ted;
  in.cdc_ted_valid = cdc_ted_valid;
  msl_timing_step(m, &in, &out);

  msl_dpi_put_ints(tim_x, out.tim_x, words);
  msl_dpi_put_ints(tim_y, out.tim_y, words);
  *tim_tag = out.tim_tag;
  *tim_freq_corr = out.tim_freq_corr;
  *tim_range_err = out.tim_range_err;
  *tim_status = (int)out.tim_status;
}

void msl_timing_model_free(void *handle) { msl_timing_destroy((msl_timing_model_t *)handle); }

#ifdef __cplusplus
}
#endif
#endif
