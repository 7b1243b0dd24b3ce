/* Dispersion compensation model */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

void msl_dft_direct(int n, const double *in_re, const double *in_im, double *out_re,
                    double *out_im, int sign) {
  int k, i;
  for (k = 0; k < n; k++) {
    double sum_re = 0.0, sum_im = 0.0;
    for (i = 0; i < n; i++) {
      /* Reduce the index product first to keep the angle exact */
      long turn = ((long)k * i) % n;
      double angle = sign * 2.0 * M_PI * (double)turn / n;
      double c = cos(angle), s = sin(angle);
      sum_re += in_re[i] * c - in_im[i] * s;
      sum_im += in_re[i] * s + in_im[i] * c;
    }
    out_re[k] = sum_re;
    out_im[k] = sum_im;
  }
}

void msl_fft_double(int n, double *re, double *im, int sign) {
  int i, j, bit, len;

  /* Reorder by bit reversal */
  for (i = 1, j = 0; i < n; i++) {
    for (bit = n >> 1; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      double t = re[i];
      re[i] = re[j];
      re[j] = t;
      t = im[i];
      im[i] = im[j];
      im[j] = t;
    }
  }

  /* Combine butterflies */
  for (len = 2; len <= n; len <<= 1) {
    int half = len >> 1;
    for (j = 0; j < half; j++) {
      double angle = sign * 2.0 * M_PI * j / len;
      double c = cos(angle), s = sin(angle);
      for (i = 0; i < n; i += len) {
        double b_re = re[i + j + half] * c - im[i + j + half] * s;
        double b_im = re[i + j + half] * s + im[i + j + half] * c;
        re[i + j + half] = re[i + j] - b_re;
        im[i + j + half] = im[i + j] - b_im;
        re[i + j] += b_re;
        im[i + j] += b_im;
      }
    }
  }
}

#define CDC_RING 128

typedef struct {
  int spec[2][2 * MSL_NFFT_MAX];
  int out[2][2 * MSL_S_MAX];
  int ted;
  int tag;
  int sel;
} cdc_slot_t;

typedef struct {
  int valid;
  int bank;
  int addr;
  uint32_t data;
} cdc_write_t;

struct msl_cdc_model {
  msl_geom_t geom;
  int stages;
  int half_width;
  int l_cdc;
  int l_ted;
  int l_bank;
  int twiddle_re[MSL_NFFT_MAX / 2];
  int twiddle_im[MSL_NFFT_MAX / 2];
  int bank[2][MSL_NFFT_MAX][2];
  int sel;
  cdc_write_t write_q1;
  cdc_write_t write_q2;
  int prev[2][2 * MSL_S_MAX];
  long long cycle;
  cdc_slot_t slot[CDC_RING];
};

static int bit_reverse(int value, int bits) {
  int result = 0, k;
  for (k = 0; k < bits; k++) result |= ((value >> k) & 1) << (bits - 1 - k);
  return result;
}

/* Radix-2 DIT core on 16-bit words, input in bit-reversed order */
static void cdc_fft_core(const msl_cdc_model_t *m, int *re, int *im, int inverse) {
  int n = m->geom.nfft, stages = m->stages, s, g, j;
  for (s = 0; s < stages; s++) {
    int h = 1 << s;
    int sh = inverse ? 0 : 1;
    for (g = 0; g < n / (2 * h); g++) {
      for (j = 0; j < h; j++) {
        int i = g * 2 * h + j, i2 = i + h;
        int t = j << (stages - 1 - s);
        int64_t wr = m->twiddle_re[t], wi = m->twiddle_im[t];
        int64_t pr = (int64_t)re[i2] * wr - (int64_t)im[i2] * wi;
        int64_t pi = (int64_t)re[i2] * wi + (int64_t)im[i2] * wr;
        int64_t ar = (int64_t)re[i] * 16384, ai = (int64_t)im[i] * 16384;
        re[i] = (int)msl_sat(msl_shr_half_up(ar + pr, 14 + sh), 16);
        im[i] = (int)msl_sat(msl_shr_half_up(ai + pi, 14 + sh), 16);
        re[i2] = (int)msl_sat(msl_shr_half_up(ar - pr, 14 + sh), 16);
        im[i2] = (int)msl_sat(msl_shr_half_up(ai - pi, 14 + sh), 16);
      }
    }
  }
}

void msl_cdc_fft_forward(const msl_cdc_model_t *m, const int *x, int *spec) {
  int n = m->geom.nfft, k;
  int re[MSL_NFFT_MAX], im[MSL_NFFT_MAX];
  for (k = 0; k < n; k++) {
    int src = bit_reverse(k, m->stages);
    re[k] = 32 * x[2 * src];
    im[k] = 32 * x[2 * src + 1];
  }
  cdc_fft_core(m, re, im, 0);
  for (k = 0; k < n; k++) {
    spec[2 * k] = re[k];
    spec[2 * k + 1] = im[k];
  }
}

void msl_cdc_fft_inverse(const msl_cdc_model_t *m, const int *spec, int *y) {
  int n = m->geom.nfft, k;
  int re[MSL_NFFT_MAX], im[MSL_NFFT_MAX];

  /* Swap components in and out to run the forward core backwards */
  for (k = 0; k < n; k++) {
    int src = bit_reverse(k, m->stages);
    re[k] = spec[2 * src + 1];
    im[k] = spec[2 * src];
  }
  cdc_fft_core(m, re, im, 1);
  for (k = 0; k < n; k++) {
    y[2 * k] = im[k];
    y[2 * k + 1] = re[k];
  }
}

static void cdc_reset_banks(msl_cdc_model_t *m) {
  int b, k;
  for (b = 0; b < 2; b++) {
    for (k = 0; k < MSL_NFFT_MAX; k++) {
      m->bank[b][k][0] = 16384;
      m->bank[b][k][1] = 0;
    }
  }
}

msl_cdc_model_t *msl_cdc_create(int p) {
  msl_cdc_model_t *m = (msl_cdc_model_t *)calloc(1, sizeof(msl_cdc_model_t));
  int t, levels;
  if (!m) return NULL;
  if (msl_geom_init(&m->geom, p) != 0) {
    free(m);
    return NULL;
  }
  m->stages = m->geom.log2_nfft;
  m->half_width = (p + 9) / 10 + 11;
  levels = msl_clog2(4 * m->half_width + 2);
  m->l_cdc = 6 * m->stages + 5;
  m->l_ted = 3 * m->stages + 7 + levels;
  m->l_bank = 3 * m->stages + 1;

  /* Twiddles from the 512-point table */
  for (t = 0; t < m->geom.nfft / 2; t++) {
    int t512 = t * (512 / m->geom.nfft);
    m->twiddle_re[t] = (int)floor(cos(2.0 * M_PI * t512 / 512.0) * 16384.0 + 0.5);
    m->twiddle_im[t] = (int)floor(-sin(2.0 * M_PI * t512 / 512.0) * 16384.0 + 0.5);
  }
  cdc_reset_banks(m);
  return m;
}

void msl_cdc_destroy(msl_cdc_model_t *m) { free(m); }

int msl_cdc_latency(const msl_cdc_model_t *m) { return m->l_cdc; }

int msl_cdc_ted_latency(const msl_cdc_model_t *m) { return m->l_ted; }

static const cdc_slot_t *cdc_slot_at(const msl_cdc_model_t *m, long long cycle) {
  return &m->slot[(int)(((cycle % CDC_RING) + CDC_RING) % CDC_RING)];
}

void msl_cdc_peek(const msl_cdc_model_t *m, int rst_n, msl_cdc_out_t *out) {
  const cdc_slot_t *data = cdc_slot_at(m, m->cycle - m->l_cdc);
  const cdc_slot_t *ted = cdc_slot_at(m, m->cycle - m->l_ted);
  const cdc_slot_t *bank = cdc_slot_at(m, m->cycle - m->l_bank);
  int words = 2 * m->geom.s;
  memcpy(out->cdc_x, data->out[0], words * sizeof(int));
  memcpy(out->cdc_y, data->out[1], words * sizeof(int));
  out->cdc_ted = (int)msl_mask(ted->ted, MSL_W_TED);
  if (rst_n) {
    out->cdc_tag = data->tag;
    out->cdc_ted_valid = (ted->tag >> MSL_TAG_VALID) & 1;
    out->cdc_bank_active = bank->sel;
  } else {
    out->cdc_tag = 0;
    out->cdc_ted_valid = 0;
    out->cdc_bank_active = 0;
  }
}

/* Coefficient multiply, inverse transform and timing error of one block */
static void cdc_filter(msl_cdc_model_t *m, cdc_slot_t *slot) {
  int n = m->geom.nfft, s = m->geom.s, pol, k, mm;
  int spec[2][2 * MSL_NFFT_MAX];
  int y[2 * MSL_NFFT_MAX];
  int64_t sum = 0;
  for (pol = 0; pol < 2; pol++) {
    for (k = 0; k < n; k++) {
      int64_t xr = slot->spec[pol][2 * k], xi = slot->spec[pol][2 * k + 1];
      int64_t hr = m->bank[slot->sel][k][0], hi = m->bank[slot->sel][k][1];
      spec[pol][2 * k] = (int)msl_sat(msl_shr_half_up(xr * hr - xi * hi, 14), 16);
      spec[pol][2 * k + 1] = (int)msl_sat(msl_shr_half_up(xr * hi + xi * hr, 14), 16);
    }
    msl_cdc_fft_inverse(m, spec[pol], y);
    for (k = 0; k < 2 * s; k++) slot->out[pol][k] = (int)msl_sat(msl_shr_half_up(y[2 * s + k], 5), 10);
    for (mm = -m->half_width; mm <= m->half_width; mm++) {
      int c = 3 * n / 4 + mm, d = n / 4 + mm;
      int64_t cr = spec[pol][2 * c], ci = spec[pol][2 * c + 1];
      int64_t dr = spec[pol][2 * d], di = spec[pol][2 * d + 1];
      sum += ci * dr - cr * di;
    }
  }
  slot->ted = (int)msl_sat(msl_shr_half_up(sum, 10), MSL_W_TED);
}

void msl_cdc_step(msl_cdc_model_t *m, const msl_cdc_in_t *in, msl_cdc_out_t *out) {
  int s = m->geom.s, pol, k;
  long long c = m->cycle;
  cdc_slot_t *slot = &m->slot[(int)(c % CDC_RING)];
  int x[2 * MSL_NFFT_MAX];

  msl_cdc_peek(m, in->rst_n, out);

  /* Reset control state, or apply the write made two cycles ago */
  if (!in->rst_n) {
    cdc_reset_banks(m);
    m->sel = 0;
    m->write_q1.valid = 0;
    m->write_q2.valid = 0;
    for (k = 0; k < m->l_cdc; k++) {
      cdc_slot_t *old = &m->slot[(int)((c - k + CDC_RING) % CDC_RING)];
      old->tag = 0;
      old->sel = 0;
    }
  } else if (m->write_q2.valid) {
    uint32_t data = m->write_q2.data;
    m->bank[m->write_q2.bank][m->write_q2.addr][0] = (int)(int16_t)(data & 0xffffu);
    m->bank[m->write_q2.bank][m->write_q2.addr][1] = (int)(int16_t)(data >> 16);
  }

  /* Transform this block with its history, an invalid block taken as zeros */
  for (pol = 0; pol < 2; pol++) {
    const int *cur = pol ? in->tim_y : in->tim_x;
    memcpy(x, m->prev[pol], 2 * s * sizeof(int));
    if ((in->tim_tag >> MSL_TAG_VALID) & 1)
      memcpy(x + 2 * s, cur, 2 * s * sizeof(int));
    else
      memset(x + 2 * s, 0, 2 * s * sizeof(int));
    msl_cdc_fft_forward(m, x, slot->spec[pol]);
    memcpy(m->prev[pol], x + 2 * s, 2 * s * sizeof(int));
  }
  if (in->rst_n) {
    if ((in->tim_tag >> MSL_TAG_PRE) & 1) m->sel = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_CD_BANK_LSB, 1);
    slot->tag = in->tim_tag & ((1 << MSL_W_TAG) - 1);
  } else {
    slot->tag = 0;
  }
  slot->sel = m->sel;

  /* Filter the block that reaches the multiplier in this cycle */
  if (c >= 3 * m->stages) cdc_filter(m, &m->slot[(int)((c - 3 * m->stages) % CDC_RING)]);

  /* Register the write of this cycle */
  m->write_q2 = m->write_q1;
  m->write_q1.valid = in->rst_n && in->reg_cd_wr_en;
  m->write_q1.bank = in->reg_cd_wr_bank & 1;
  m->write_q1.addr = in->reg_cd_wr_addr & (m->geom.nfft - 1);
  m->write_q1.data = in->reg_cd_wr_data;
  m->cycle++;
}

#ifndef MSL_MODEL_NO_DPI
#include "msl_model_dpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void *msl_cdc_model_new(int p) { return msl_cdc_create(p); }

void msl_cdc_model_step(void *handle, int rst_n, const svOpenArrayHandle tim_x,
                        const svOpenArrayHandle tim_y, int tim_tag,
                        const svBitVecVal *reg_stg_cfg, int reg_cd_wr_en, int reg_cd_wr_bank,
                        int reg_cd_wr_addr, int reg_cd_wr_data, const svOpenArrayHandle cdc_x,
                        const svOpenArrayHandle cdc_y, int *cdc_tag, int *cdc_ted,
                        int *cdc_ted_valid, int *cdc_bank_active) {
  msl_cdc_model_t *m = (msl_cdc_model_t *)handle;
  static msl_cdc_in_t in;
  static msl_cdc_out_t out;
  int words = 2 * m->geom.s;

  in.rst_n = rst_n;
  msl_dpi_get_ints(tim_x, in.tim_x, words);
  msl_dpi_get_ints(tim_y, in.tim_y, words);
  in.tim_tag = tim_tag;
  msl_dpi_get_cfg(reg_stg_cfg, in.reg_stg_cfg);
  in.reg_cd_wr_en = reg_cd_wr_en;
  in.reg_cd_wr_bank = reg_cd_wr_bank;
  in.reg_cd_wr_addr = reg_cd_wr_addr;
  in.reg_cd_wr_data = (uint32_t)reg_cd_wr_data;
  msl_cdc_step(m, &in, &out);

  msl_dpi_put_ints(cdc_x, out.cdc_x, words);
  msl_dpi_put_ints(cdc_y, out.cdc_y, words);
  *cdc_tag = out.cdc_tag;
  *cdc_ted = out.cdc_ted;
  *cdc_ted_valid = out.cdc_ted_valid;
  *cdc_bank_active = out.cdc_bank_active;
}

void msl_cdc_model_fft(void *handle, int inverse, const svOpenArrayHandle in_values,
                       const svOpenArrayHandle out_values) {
  msl_cdc_model_t *m = (msl_cdc_model_t *)handle;
  static int a[2 * MSL_NFFT_MAX], b[2 * MSL_NFFT_MAX];
  int words = 2 * m->geom.nfft;
  msl_dpi_get_ints(in_values, a, words);
  if (inverse) msl_cdc_fft_inverse(m, a, b);
  else msl_cdc_fft_forward(m, a, b);
  msl_dpi_put_ints(out_values, b, words);
}

void msl_cdc_model_free(void *handle) { msl_cdc_destroy((msl_cdc_model_t *)handle); }

#ifdef __cplusplus
}
#endif
#endif
