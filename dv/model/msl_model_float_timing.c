/* Timing recovery, floating-point twin */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define FTIM_LATENCY 9
#define FTIM_RING 16

struct msl_timing_float {
  msl_geom_t geom;
  double t_min;
  double t_max;
  double nco;
  double freq;
  int kp;
  int ki;
  double nco_after[FTIM_RING];
  double freq_after[FTIM_RING];
  int clamped[FTIM_RING];
  int tag_prev;
  double input[4][4][MSL_S_MAX];
  double out_x[FTIM_RING][2 * MSL_S_MAX];
  double out_y[FTIM_RING][2 * MSL_S_MAX];
  long long cycle;
};

static int ftim_ring(long long cycle) { return (int)(((cycle % FTIM_RING) + FTIM_RING) % FTIM_RING); }

static void ftiming_reset(msl_timing_float_t *m) {
  m->nco = 0.0;
  m->freq = 0.0;
  m->kp = MSL_CFG_TIM_KP_RESET;
  m->ki = MSL_CFG_TIM_KI_RESET;
  memset(m->nco_after, 0, sizeof(m->nco_after));
  memset(m->freq_after, 0, sizeof(m->freq_after));
  memset(m->clamped, 0, sizeof(m->clamped));
  m->tag_prev = 0;
}

msl_timing_float_t *msl_timing_float_create(int p) {
  msl_timing_float_t *m = (msl_timing_float_t *)calloc(1, sizeof(msl_timing_float_t));
  if (!m) return NULL;
  if (msl_geom_init(&m->geom, p) != 0) {
    free(m);
    return NULL;
  }
  m->t_min = -32.0;
  m->t_max = m->geom.s + 32.0 - 1.0 / 65536.0;
  ftiming_reset(m);
  return m;
}

void msl_timing_float_destroy(msl_timing_float_t *m) { free(m); }

void msl_timing_float_peek(const msl_timing_float_t *m, int rst_n, msl_timing_fout_t *out) {
  long long c = m->cycle;
  memcpy(out->tim_x, m->out_x[ftim_ring(c - FTIM_LATENCY)], 2 * m->geom.s * sizeof(double));
  memcpy(out->tim_y, m->out_y[ftim_ring(c - FTIM_LATENCY)], 2 * m->geom.s * sizeof(double));
  out->tim_tag = rst_n ? m->tag_prev : 0;
  out->tim_freq_corr = rst_n ? m->freq_after[ftim_ring(c - 3)] : 0.0;
  out->tim_range_err = rst_n ? m->clamped[ftim_ring(c - 4)] : 0;
  out->tim_delay = rst_n ? m->nco_after[ftim_ring(c - 5)] : 0.0;
}

static void ftiming_interpolate(msl_timing_float_t *m, long long t) {
  int s = m->geom.s, lane, n, k;
  double nco = m->nco_after[ftim_ring(t - 3)];
  int delay = (int)floor(nco);
  double u = (nco - delay) * 64.0;
  double w0 = u * (u - 64) / 8192.0, w1 = (8192 - u * (u + 64)) / 8192.0, w2 = u * (192 - u) / 8192.0;
  for (lane = 0; lane < 4; lane++) {
    double *dest = (lane < 2) ? m->out_x[ftim_ring(t)] : m->out_y[ftim_ring(t)];
    for (n = 0; n < s; n++) {
      int base = 2 * s + n - delay;
      double at[4];
      for (k = 0; k < 4; k++) {
        int pos = base + 1 - k, block = pos / s;
        at[k] = m->input[ftim_ring(t - 2 + block) & 3][lane][pos - block * s];
      }
      dest[2 * n + (lane & 1)] = w0 * (at[0] + at[3]) + w1 * at[1] + w2 * at[2];
    }
  }
}

void msl_timing_float_step(msl_timing_float_t *m, const msl_timing_fin_t *in, msl_timing_fout_t *out) {
  int s = m->geom.s, n, slot;
  long long c = m->cycle;

  msl_timing_float_peek(m, in->rst_n, out);

  slot = ftim_ring(c) & 3;
  for (n = 0; n < s; n++) {
    m->input[slot][0][n] = in->ing_x[2 * n];
    m->input[slot][1][n] = in->ing_x[2 * n + 1];
    m->input[slot][2][n] = in->ing_y[2 * n];
    m->input[slot][3][n] = in->ing_y[2 * n + 1];
  }

  if (!in->rst_n) {
    ftiming_reset(m);
  } else {
    int w = m->geom.w_tdly;
    double step = 0.0, stepi = 0.0, next;
    if (in->seq_tim_apply) {
      m->kp = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_TIM_KP_LSB, MSL_W_GAIN);
      m->ki = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_TIM_KI_LSB, MSL_W_GAIN);
    }
    if (in->cdc_ted_valid && in->seq_tim_loop_en) {
      step = ldexp(in->cdc_ted, -m->kp) / 65536.0;
      stepi = ldexp(in->cdc_ted, -m->ki);
    }
    if (in->reg_tim_load)
      next = (double)msl_wrap(in->reg_tim_delay, w) + (in->reg_tim_phase & 0xffff) / 65536.0;
    else
      next = m->nco - step + (in->seq_delay_adj_en ? (double)msl_wrap(in->seq_delay_adj, w) : 0.0);
    m->clamped[ftim_ring(c)] = (next < m->t_min || next > m->t_max);
    m->nco = m->clamped[ftim_ring(c)] ? next - floor(next) : next;
    m->freq -= stepi;
    m->tag_prev = in->seq_tag & ((1 << MSL_W_TAG) - 1);
  }
  m->nco_after[ftim_ring(c)] = m->nco;
  m->freq_after[ftim_ring(c)] = m->freq;
  if (!in->rst_n) m->clamped[ftim_ring(c)] = 0;

  ftiming_interpolate(m, c - 1);
  m->cycle++;
}
