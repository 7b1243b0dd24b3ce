/* Whole-receiver implementation penalty */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "../msl_harness.h"

#define PEN_CLOCK_HZ 480e6
#define PEN_SF_RING 8
#define PEN_RESET_CYCLES 10
#define PEN_ACQUIRE_LIMIT 3000000LL
#define PEN_RING 128
#define PEN_MAX_POINTS 24

/* Stages that can be made ideal */
enum {
  PEN_INGEST = 1 << 0,
  PEN_TIMING = 1 << 1,
  PEN_CDC = 1 << 2,
  PEN_EQUALIZER = 1 << 3,
  PEN_FREQ = 1 << 4,
  PEN_CPR = 1 << 5,
  PEN_DEMAP = 1 << 6,
  PEN_FREQ_TWIN = 1 << 7,
  PEN_CPR_DD = 1 << 8,
  PEN_CPR_DD2 = 1 << 9
};

#define PEN_STAGES 10

static const char *const stage_name[PEN_STAGES] = {"ingest", "timing", "cdc",     "equalizer", "freq",
                                                   "cpr",    "demap",  "freqtwin", "cprdd",     "cprdd2"};
static const char *const format_name[4] = {"QPSK", "16QAM", "32QAM", "64QAM"};
static const int format_bits[4] = {2, 4, 5, 6};
static const int format_largest[4] = {1, 3, 5, 7};

/* One measured curve */
typedef struct {
  int p;
  int fmt;
  const char *channel;
  double cfo_hz;
  double clock_ppm;
  double cd_span;
  double pol_theta;
  double pol_phase;
  double skew[4];
  double linewidth_hz;
  uint32_t seed;
  unsigned ideal;
  int points;
  double esn0[PEN_MAX_POINTS];
  double acquire_esn0;
  int settle_superframes;
  int step_superframes;
  int min_superframes;
  int max_superframes;
  long long target_errors;
  int llr_scale;
  int window_code;
  double adc_gain;
  int exact_seed;
  int start_symbol;
  int track_kc;
  int track_mu_dd;
  long long settle_blocks;
  int freeze;
} pen_case_t;

/* Register settings, those of the acquisition harness */
static msl_harness_settings_t settings = MSL_HARNESS_SETTINGS;

/* Proportional gain of the cold start, the build's own when negative, and the gain after lock */
static int cold_kp = -1;
static int track_kp = 2;

static uint32_t timing_kp(int p) { return msl_harness_timing_kp(p, cold_kp); }

/* Refinement passes and 32QAM lift of the carrier recovery twin, an experiment of this harness only */
static int twin_passes = 2;
static int twin_shift = -1;
static int twin_limit = -1;

/* Tap count of the equalizer twin, the build's own when zero */
static int twin_taps = 0;

/* Twins and genies that stand in for units of the chain */
typedef struct {
  int p;
  int s;
  int ahead;
  unsigned ideal;
  double cfo_turns;

  msl_ingest_float_t *ingest;
  msl_ingest_fin_t ingest_in;
  msl_ingest_fout_t ingest_out;
  int ingest_ready;

  msl_timing_float_t *timing;
  msl_timing_fin_t timing_in;
  msl_timing_fout_t timing_out;
  int timing_ready;

  msl_cdc_float_t *cdc;
  msl_cdc_fin_t cdc_in;
  msl_cdc_fout_t cdc_out;
  int cdc_ready;

  msl_equalizer_float_t *equalizer;
  msl_equalizer_fin_t equalizer_in;
  msl_equalizer_fout_t equalizer_out;
  int equalizer_ready;

  msl_freq_float_t *freq;
  long long freq_cycle;
  double freq_theta;
  int freq_x[8][2 * MSL_P_MAX];
  int freq_y[8][2 * MSL_P_MAX];
  int freq_tag[8];
  int freq_ph[8][MSL_G];
  uint32_t freq_est[8];

  msl_cpr_float_t *cpr;
  int cpr_in_tag[PEN_RING];
  int cpr_raw_x[PEN_RING][2 * MSL_P_MAX];
  int cpr_raw_y[PEN_RING][2 * MSL_P_MAX];
  long long cpr_calls;
  int cpr_in_x[PEN_RING][2 * MSL_P_MAX];
  int cpr_in_y[PEN_RING][2 * MSL_P_MAX];
  int cpr_out_fmt[PEN_RING];
  int cpr_out_window[PEN_RING];
  int cpr_out_tag[PEN_RING];
  int cpr_out_x[PEN_RING][2 * MSL_P_MAX];
  int cpr_out_y[PEN_RING][2 * MSL_P_MAX];
  long long cpr_outputs;
  long long cpr_misses;

  /* Float decision error for the float equalizer, when the whole chain is float */
  long long cycle;
  int err_latency;
  int eq_tag[PEN_RING];
  double eq_x[PEN_RING][2 * MSL_G];
  double eq_y[PEN_RING][2 * MSL_G];
  double err_x[PEN_RING][2 * MSL_G];
  double err_y[PEN_RING][2 * MSL_G];
  int err_valid[PEN_RING];

  /* Equalizer held from the end of settling on */
  int freeze_now;
} pen_ideal_t;

static int round_port(double value, int bits) { return (int)msl_sat((int64_t)floor(value + 0.5), bits); }

static void to_double(const int *in, double *out, int count) {
  int k;
  for (k = 0; k < count; k++) out[k] = in[k];
}

static void to_port(const double *in, int *out, int count, int bits) {
  int k;
  for (k = 0; k < count; k++) out[k] = round_port(in[k], bits);
}

static void nearest_point(int fmt, double re, double im, double *d_re, double *d_im);

/* Refine the twin's phase by a decision-directed estimate over the same window. Each sub-block adds
   r conj(d), with r the twin's input and d the decision on its output, so that every term lies in
   the input frame and the sub-blocks of a window add coherently. Returns 0 until the window is
   complete. */
static int refine_block(const pen_ideal_t *d, long long n, int (*dec_x)[2 * MSL_P_MAX],
                        int (*dec_y)[2 * MSL_P_MAX], int *x_out, int *y_out) {
  int slot = (int)(n % PEN_RING), subs = d->p / MSL_SUB_LEN;
  int window = d->cpr_out_window[slot], fmt = d->cpr_out_fmt[slot];
  int before = (window - 1) >> 1, after = window >> 1, pol, j, lane;
  int valid = (d->cpr_out_tag[slot] >> MSL_TAG_VALID) & 1;
  long long last = (n * subs + subs - 1 + after) / subs;

  if (n * subs < before || last >= d->cpr_outputs || d->cpr_outputs - n + 4 > PEN_RING) return 0;
  for (pol = 0; pol < 2; pol++) {
    for (j = 0; j < subs; j++) {
      long long global = n * subs + j, i;
      double sum_re = 0.0, sum_im = 0.0, norm, c, s;
      for (i = global - before; i <= global + after; i++) {
        int member = (int)((i / subs) % PEN_RING);
        const int *in = pol ? d->cpr_in_y[member] : d->cpr_in_x[member];
        const int *out = pol ? dec_y[member] : dec_x[member];
        if (((d->cpr_out_tag[member] >> MSL_TAG_VALID) & 1) != valid) continue;
        for (lane = MSL_SUB_LEN * (int)(i % subs); lane < MSL_SUB_LEN * (int)(i % subs + 1); lane++) {
          double dr, di;
          nearest_point(fmt, out[2 * lane], out[2 * lane + 1], &dr, &di);
          sum_re += in[2 * lane] * dr + in[2 * lane + 1] * di;
          sum_im += in[2 * lane + 1] * dr - in[2 * lane] * di;
        }
      }
      norm = sqrt(sum_re * sum_re + sum_im * sum_im);
      c = norm > 0 ? sum_re / norm : 1.0;
      s = norm > 0 ? sum_im / norm : 0.0;
      for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++) {
        const int *in = pol ? d->cpr_in_y[slot] : d->cpr_in_x[slot];
        int *dst = pol ? y_out : x_out;
        dst[2 * lane] = round_port(in[2 * lane] * c + in[2 * lane + 1] * s, MSL_W_SYM);
        dst[2 * lane + 1] = round_port(in[2 * lane + 1] * c - in[2 * lane] * s, MSL_W_SYM);
      }
    }
  }
  return 1;
}

/* Repeat the refinement once, deciding on the refined neighbours */
static int refine_twice(const pen_ideal_t *d, long long n, int *x_out, int *y_out) {
  static int first_x[PEN_RING][2 * MSL_P_MAX], first_y[PEN_RING][2 * MSL_P_MAX];
  int subs = d->p / MSL_SUB_LEN, reach = (4 + subs - 1) / subs;
  long long m;
  for (m = n - reach; m <= n + reach; m++) {
    int slot = (int)(m % PEN_RING);
    if (m < 0 || !refine_block(d, m, (int (*)[2 * MSL_P_MAX])d->cpr_out_x,
                               (int (*)[2 * MSL_P_MAX])d->cpr_out_y, first_x[slot], first_y[slot]))
      return 0;
  }
  return refine_block(d, n, first_x, first_y, x_out, y_out);
}

/* Replace unit outputs before they are routed */
static void ideal_outputs(pen_ideal_t *d, msl_rx_probe_t *now) {
  int s = d->s, p = d->p;

  if ((d->ideal & PEN_INGEST) && d->ingest_ready) {
    to_port(d->ingest_out.ing_x, now->ingest.ing_x, 2 * s, MSL_W_SMP);
    to_port(d->ingest_out.ing_y, now->ingest.ing_y, 2 * s, MSL_W_SMP);
    now->ingest.ing_valid = d->ingest_out.ing_valid;
    now->ingest.ing_sat = d->ingest_out.ing_sat;
  }

  if ((d->ideal & PEN_TIMING) && d->timing_ready) {
    double nco = d->timing_out.tim_delay;
    int delay = (int)floor(nco), mu = (int)floor((nco - delay) * 65536.0);
    to_port(d->timing_out.tim_x, now->timing.tim_x, 2 * s, MSL_W_SMP);
    to_port(d->timing_out.tim_y, now->timing.tim_y, 2 * s, MSL_W_SMP);
    now->timing.tim_tag = d->timing_out.tim_tag;
    now->timing.tim_freq_corr = (int)msl_mask((int64_t)floor(d->timing_out.tim_freq_corr + 0.5), MSL_W_FCORR);
    now->timing.tim_range_err = d->timing_out.tim_range_err;
    now->timing.tim_status = (now->timing.tim_status & 0xf8000000u) | ((uint32_t)mu & 0xffffu) |
                             (((uint32_t)delay & 0x3ffu) << 16) | ((uint32_t)d->timing_out.tim_range_err << 26);
  }

  if ((d->ideal & PEN_CDC) && d->cdc_ready) {
    to_port(d->cdc_out.cdc_x, now->cdc.cdc_x, 2 * s, MSL_W_SYM);
    to_port(d->cdc_out.cdc_y, now->cdc.cdc_y, 2 * s, MSL_W_SYM);
    now->cdc.cdc_tag = d->cdc_out.cdc_tag;
    now->cdc.cdc_ted = (int)msl_mask((int64_t)floor(d->cdc_out.cdc_ted + 0.5), MSL_W_TED);
    now->cdc.cdc_ted_valid = d->cdc_out.cdc_ted_valid;
  }

  if ((d->ideal & PEN_EQUALIZER) && d->equalizer_ready) {
    int slot = (int)(d->cycle % PEN_RING);
    d->eq_tag[slot] = d->equalizer_out.eq_tag;
    memcpy(d->eq_x[slot], d->equalizer_out.eq_x, sizeof(d->eq_x[slot]));
    memcpy(d->eq_y[slot], d->equalizer_out.eq_y, sizeof(d->eq_y[slot]));
    to_port(d->equalizer_out.eq_x, now->equalizer.eq_x, 2 * p, MSL_W_SYM);
    to_port(d->equalizer_out.eq_y, now->equalizer.eq_y, 2 * p, MSL_W_SYM);
    now->equalizer.eq_tag = d->equalizer_out.eq_tag;
  }

  /* The frequency stand-in shows a block four cycles after it left the equalizer */
  if ((d->ideal & (PEN_FREQ | PEN_FREQ_TWIN)) && d->freq_cycle >= 4) {
    int slot = (int)((d->freq_cycle - 4) % 8);
    memcpy(now->freq.frq_x, d->freq_x[slot], sizeof(int) * 2 * p);
    memcpy(now->freq.frq_y, d->freq_y[slot], sizeof(int) * 2 * p);
    memcpy(now->freq.frq_ph, d->freq_ph[slot], sizeof(now->freq.frq_ph));
    now->freq.frq_tag = d->freq_tag[slot];
    now->freq.frq_est = d->freq_est[slot];
  }

  /* Find the float carrier recovery output of the block that the fixed unit shows. Search only
     near the unit's own latency, because a tag repeats every superframe. */
  if ((d->ideal & PEN_CPR) && ((now->cpr.cpr_tag >> MSL_TAG_VALID) & 1)) {
    long long n, newest = d->cpr_calls - msl_cpr_latency(p) + 2;
    int found = 0;
    if (newest > d->cpr_outputs - 1) newest = d->cpr_outputs - 1;
    for (n = newest; n >= 0 && n >= newest - 4 && n >= d->cpr_outputs - PEN_RING + 4; n--) {
      int slot = (int)(n % PEN_RING);
      if (d->cpr_out_tag[slot] == now->cpr.cpr_tag) {
        int refined = 0;
        if (d->ideal & PEN_CPR_DD2) refined = refine_twice(d, n, now->cpr.cpr_x, now->cpr.cpr_y);
        else if (d->ideal & PEN_CPR_DD)
          refined = refine_block(d, n, (int (*)[2 * MSL_P_MAX])d->cpr_out_x,
                                 (int (*)[2 * MSL_P_MAX])d->cpr_out_y, now->cpr.cpr_x, now->cpr.cpr_y);
        if (!refined) {
          memcpy(now->cpr.cpr_x, d->cpr_out_x[slot], sizeof(int) * 2 * p);
          memcpy(now->cpr.cpr_y, d->cpr_out_y[slot], sizeof(int) * 2 * p);
        }
        found = 1;
        break;
      }
    }
    if (!found) d->cpr_misses++;
  }
}

/* Nearest point of a format in symbol LSBs */
static void nearest_point(int fmt, double re, double im, double *d_re, double *d_im) {
  int g = msl_channel_grid(fmt), m = format_largest[fmt];
  int n_re = 2 * (int)floor(re / (2.0 * g)) + 1, n_im = 2 * (int)floor(im / (2.0 * g)) + 1;
  if (n_re > m) n_re = m;
  if (n_re < -m) n_re = -m;
  if (n_im > m) n_im = m;
  if (n_im < -m) n_im = -m;
  if (fmt == MSL_FMT_QAM32 && abs(n_re) == 5 && abs(n_im) == 5) {
    if (fabs(re) >= fabs(im)) n_im = n_im > 0 ? 3 : -3;
    else n_re = n_re > 0 ? 3 : -3;
  }
  *d_re = (double)g * n_re;
  *d_im = (double)g * n_im;
}

/* Schedule the decision error of a float carrier recovery block for the float equalizer. The
   rotation back into the equalizer frame is the ratio of equalizer output to carrier recovery
   output, which the twins do not show per lane. */
static void float_error(pen_ideal_t *d, int fmt, int tag, const double *x, const double *y) {
  long long n;
  int pol, lane;
  for (n = d->cycle; n >= 0 && n > d->cycle - PEN_RING; n--) {
    int slot = (int)(n % PEN_RING), due;
    if (d->eq_tag[slot] != tag) continue;
    due = (int)((n + d->err_latency) % PEN_RING);
    d->err_valid[due] = (tag >> MSL_TAG_VALID) & 1;
    for (pol = 0; pol < 2; pol++) {
      const double *eq = pol ? d->eq_y[slot] : d->eq_x[slot], *cpr = pol ? y : x;
      double *err = pol ? d->err_y[due] : d->err_x[due];
      for (lane = 0; lane < MSL_G; lane++) {
        double yr = cpr[2 * lane], yi = cpr[2 * lane + 1], er = eq[2 * lane], ei = eq[2 * lane + 1];
        double power = yr * yr + yi * yi, dr, di;
        double rr = power > 0 ? (er * yr + ei * yi) / power : 1.0;
        double ri = power > 0 ? (ei * yr - er * yi) / power : 0.0;
        nearest_point(fmt, yr, yi, &dr, &di);
        err[2 * lane] = er - (dr * rr - di * ri);
        err[2 * lane + 1] = ei - (dr * ri + di * rr);
      }
    }
    return;
  }
}

/* Clock the stand-ins with the unit inputs of this cycle */
static void ideal_inputs(pen_ideal_t *d, msl_rx_ports_t *ports) {
  int s = d->s, p = d->p, k;

  if (d->ideal & PEN_INGEST) {
    msl_ingest_fin_t *f = &d->ingest_in;
    const msl_ingest_in_t *u = ports->ingest;
    f->rst_n = u->rst_n;
    to_double(u->adc_xi, f->adc_xi, s);
    to_double(u->adc_xq, f->adc_xq, s);
    to_double(u->adc_yi, f->adc_yi, s);
    to_double(u->adc_yq, f->adc_yq, s);
    f->adc_valid = u->adc_valid;
    memcpy(f->reg_stg_cfg, u->reg_stg_cfg, sizeof(f->reg_stg_cfg));
    f->seq_ing_apply = u->seq_ing_apply;
    msl_ingest_float_step(d->ingest, f, &d->ingest_out);
    msl_ingest_float_peek(d->ingest, 1, &d->ingest_out);
    d->ingest_ready = u->rst_n;
  }

  if (d->ideal & PEN_TIMING) {
    msl_timing_fin_t *f = &d->timing_in;
    const msl_timing_in_t *u = ports->timing;
    f->rst_n = u->rst_n;
    to_double(u->ing_x, f->ing_x, 2 * s);
    to_double(u->ing_y, f->ing_y, 2 * s);
    f->ing_valid = u->ing_valid;
    memcpy(f->reg_stg_cfg, u->reg_stg_cfg, sizeof(f->reg_stg_cfg));
    f->seq_tim_apply = u->seq_tim_apply;
    f->seq_tag = u->seq_tag;
    f->seq_tim_loop_en = u->seq_tim_loop_en;
    f->seq_delay_adj = u->seq_delay_adj;
    f->seq_delay_adj_en = u->seq_delay_adj_en;
    f->reg_tim_delay = u->reg_tim_delay;
    f->reg_tim_phase = u->reg_tim_phase;
    f->reg_tim_load = u->reg_tim_load;
    f->cdc_ted = (double)msl_wrap(u->cdc_ted, MSL_W_TED);
    f->cdc_ted_valid = u->cdc_ted_valid;
    msl_timing_float_step(d->timing, f, &d->timing_out);
    msl_timing_float_peek(d->timing, 1, &d->timing_out);
    d->timing_ready = u->rst_n;
  }

  if (d->ideal & PEN_CDC) {
    msl_cdc_fin_t *f = &d->cdc_in;
    const msl_cdc_in_t *u = ports->cdc;
    f->rst_n = u->rst_n;
    to_double(u->tim_x, f->tim_x, 2 * s);
    to_double(u->tim_y, f->tim_y, 2 * s);
    f->tim_tag = u->tim_tag;
    memcpy(f->reg_stg_cfg, u->reg_stg_cfg, sizeof(f->reg_stg_cfg));
    f->reg_cd_wr_en = u->reg_cd_wr_en;
    f->reg_cd_wr_bank = u->reg_cd_wr_bank;
    f->reg_cd_wr_addr = u->reg_cd_wr_addr;
    f->reg_cd_wr_data = u->reg_cd_wr_data;
    msl_cdc_float_step(d->cdc, f, &d->cdc_out);
    msl_cdc_float_peek(d->cdc, 1, &d->cdc_out);
    d->cdc_ready = u->rst_n;
  }

  if (d->ideal & PEN_EQUALIZER) {
    msl_equalizer_fin_t *f = &d->equalizer_in;
    const msl_equalizer_in_t *u = ports->equalizer;
    f->rst_n = u->rst_n;
    to_double(u->cdc_x, f->cdc_x, 2 * s);
    to_double(u->cdc_y, f->cdc_y, 2 * s);
    f->cdc_tag = u->cdc_tag;
    memcpy(f->reg_stg_cfg, u->reg_stg_cfg, sizeof(f->reg_stg_cfg));
    f->seq_eq_mode = u->seq_eq_mode;
    f->seq_eq_init = u->seq_eq_init;
    f->seq_eq_swap = u->seq_eq_swap;
    if (d->ideal & PEN_CPR) {
      int due = (int)(d->cycle % PEN_RING);
      memcpy(f->cpr_err_x, d->err_x[due], sizeof(f->cpr_err_x));
      memcpy(f->cpr_err_y, d->err_y[due], sizeof(f->cpr_err_y));
      f->cpr_err_valid = d->err_valid[due];
      d->err_valid[due] = 0;
    } else {
      to_double(u->cpr_err_x, f->cpr_err_x, 2 * MSL_G);
      to_double(u->cpr_err_y, f->cpr_err_y, 2 * MSL_G);
      f->cpr_err_valid = u->cpr_err_valid;
    }
    msl_equalizer_float_step(d->equalizer, f, &d->equalizer_out);
    msl_equalizer_float_peek(d->equalizer, 1, &d->equalizer_out);
    d->equalizer_ready = u->rst_n;
  }

  /* Derotate by the channel's own offset, or by the float twin of the unit */
  if (d->ideal & (PEN_FREQ | PEN_FREQ_TWIN)) {
    const msl_freq_in_t *u = ports->freq;
    int slot = (int)(d->freq_cycle % 8), pol;
    double word = d->cfo_turns;
    double in_x[2 * MSL_P_MAX], in_y[2 * MSL_P_MAX], out_x[2 * MSL_P_MAX], out_y[2 * MSL_P_MAX];
    to_double(u->eq_x, in_x, 2 * p);
    to_double(u->eq_y, in_y, 2 * p);
    if (d->ideal & PEN_FREQ_TWIN) {
      int kc = (int)msl_cfg_field(u->reg_stg_cfg, MSL_CFG_FRQ_KC_LSB, 5);
      int kp = (int)msl_cfg_field(u->reg_stg_cfg, MSL_CFG_FRQ_KP_LSB, 5);
      int ki = (int)msl_cfg_field(u->reg_stg_cfg, MSL_CFG_FRQ_KI_LSB, 5);
      double phase_before = d->freq_theta;
      msl_freq_float_block(d->freq, u->rst_n ? u->seq_frq_mode : MSL_FRQ_MODE_HOLD, kc, kp, ki,
                           (u->eq_tag >> MSL_TAG_VALID) & 1, (u->eq_tag >> MSL_TAG_ALIGNED) & 1, in_x,
                           in_y, out_x, out_y, &word);

      /* The twin keeps its phase to itself, so read it back from lane 0 where it can */
      for (k = 0; k < MSL_G; k++) {
        double a = in_x[2 * k], b = in_x[2 * k + 1], c = out_x[2 * k], e = out_x[2 * k + 1];
        double turn = (a * a + b * b > 4.0) ? atan2(b * c - a * e, a * c + b * e) / (2 * M_PI)
                                            : phase_before + k * word;
        d->freq_ph[slot][k] = (int)msl_mask((int64_t)floor(turn * 65536.0 + 0.5), MSL_W_PH);
      }
      d->freq_theta = phase_before + p * word;
    } else {
      for (k = 0; k < p; k++) {
        double turn = d->freq_theta + k * word;
        double c = cos(2 * M_PI * turn), sn = sin(2 * M_PI * turn);
        out_x[2 * k] = in_x[2 * k] * c + in_x[2 * k + 1] * sn;
        out_x[2 * k + 1] = in_x[2 * k + 1] * c - in_x[2 * k] * sn;
        out_y[2 * k] = in_y[2 * k] * c + in_y[2 * k + 1] * sn;
        out_y[2 * k + 1] = in_y[2 * k + 1] * c - in_y[2 * k] * sn;
        if (k < MSL_G)
          d->freq_ph[slot][k] = (int)msl_mask((int64_t)floor(turn * 65536.0 + 0.5), MSL_W_PH);
      }
      d->freq_theta = fmod(d->freq_theta + p * word, 1.0);
    }
    for (pol = 0; pol < 2; pol++)
      to_port(pol ? out_y : out_x, pol ? d->freq_y[slot] : d->freq_x[slot], 2 * p, MSL_W_SYM);
    d->freq_tag[slot] = u->rst_n ? u->eq_tag : 0;
    d->freq_est[slot] = (uint32_t)msl_wrap((int64_t)floor(word * 16777216.0 + 0.5), 24);
    d->freq_cycle++;
  }

  if (d->ideal & PEN_CPR) {
    const msl_cpr_in_t *u = ports->cpr;
    int fmt = (int)msl_cfg_field(u->reg_stg_cfg, MSL_CFG_FMT_LSB, 2);
    int window = (int)msl_cfg_field(u->reg_stg_cfg, MSL_CFG_CPR_A_LSB, MSL_W_CPR_A) + 1;
    double in_x[2 * MSL_P_MAX], in_y[2 * MSL_P_MAX], out_x[2 * MSL_P_MAX], out_y[2 * MSL_P_MAX], phase[2];
    to_double(u->frq_x, in_x, 2 * p);
    to_double(u->frq_y, in_y, 2 * p);
    d->cpr_in_tag[d->cpr_calls % PEN_RING] = u->frq_tag;

    /* Keep the input for the decision-directed stand-in */
    memcpy(d->cpr_raw_x[d->cpr_calls % PEN_RING], u->frq_x, sizeof(int) * 2 * p);
    memcpy(d->cpr_raw_y[d->cpr_calls % PEN_RING], u->frq_y, sizeof(int) * 2 * p);
    if (msl_cpr_float_block(d->cpr, fmt, window, (u->frq_tag >> MSL_TAG_VALID) & 1,
                            (u->frq_tag >> MSL_TAG_EPOCH) & 1, in_x, in_y, out_x, out_y, phase)) {
      int slot = (int)(d->cpr_outputs % PEN_RING);
      int from = (int)((d->cpr_calls - msl_cpr_float_delay(d->cpr)) % PEN_RING);
      d->cpr_out_tag[slot] = d->cpr_in_tag[from];
      d->cpr_out_fmt[slot] = fmt;
      d->cpr_out_window[slot] = window;
      memcpy(d->cpr_in_x[slot], d->cpr_raw_x[from], sizeof(d->cpr_in_x[slot]));
      memcpy(d->cpr_in_y[slot], d->cpr_raw_y[from], sizeof(d->cpr_in_y[slot]));
      to_port(out_x, d->cpr_out_x[slot], 2 * p, MSL_W_SYM);
      to_port(out_y, d->cpr_out_y[slot], 2 * p, MSL_W_SYM);
      d->cpr_outputs++;

      /* Take the equalizer error from the PCPE stage, as the unit does */
      if (d->ideal & PEN_EQUALIZER) {
        double pcpe_x[2 * MSL_P_MAX], pcpe_y[2 * MSL_P_MAX];
        msl_cpr_float_pcpe(d->cpr, pcpe_x, pcpe_y);
        float_error(d, d->cpr_out_fmt[slot], d->cpr_out_tag[slot], pcpe_x, pcpe_y);
      }
    }
    d->cpr_calls++;
  }
  d->cycle++;
}

static void ideal_hook(void *context, int routed, msl_rx_ports_t *ports) {
  pen_ideal_t *d = (pen_ideal_t *)context;
  if (routed && d->freeze_now) ports->equalizer->seq_eq_mode = MSL_EQ_MODE_HOLD;
  if (routed) ideal_inputs(d, ports);
  else ideal_outputs(d, ports->now);
}

static void ideal_destroy(pen_ideal_t *d);

static pen_ideal_t *ideal_create(int p, int fmt, unsigned ideal, double cfo_hz) {
  pen_ideal_t *d = (pen_ideal_t *)calloc(1, sizeof(*d));
  msl_geom_t geom;
  if (!d || msl_geom_init(&geom, p) != 0) return NULL;
  d->p = p;
  d->s = geom.s;
  d->ahead = 4 / geom.sub_blocks;
  d->ideal = ideal;
  d->cfo_turns = cfo_hz / (p * PEN_CLOCK_HZ);
  d->err_latency = 4 + 31 + d->ahead;
  if (ideal & PEN_INGEST) d->ingest = msl_ingest_float_create(p);
  if (ideal & PEN_TIMING) d->timing = msl_timing_float_create(p);
  if (ideal & PEN_CDC) d->cdc = msl_cdc_float_create(p);
  if (ideal & PEN_EQUALIZER) {
    d->equalizer = msl_equalizer_float_create(p);
    if (d->equalizer) msl_equalizer_float_set_err_latency(d->equalizer, d->err_latency);
    if (d->equalizer && twin_taps && msl_equalizer_float_set_taps(d->equalizer, twin_taps) != 0) {
      msl_equalizer_float_destroy(d->equalizer);
      d->equalizer = NULL;
    }
    if (!d->equalizer) {
      ideal_destroy(d);
      return NULL;
    }
  }
  if (ideal & PEN_FREQ_TWIN) {
    d->freq = msl_freq_float_create(p);
    if (d->freq) msl_freq_float_format(d->freq, fmt);
  }
  if (ideal & PEN_CPR) {
    d->cpr = msl_cpr_float_create(p);
    if (!d->cpr) return NULL;

    /* The decision-directed stand-ins refine the PCPE stage alone */
    msl_cpr_float_set_passes(d->cpr, (ideal & (PEN_CPR_DD | PEN_CPR_DD2)) ? 0 : twin_passes);
    if (twin_shift >= 0 || twin_limit >= 0)
      msl_cpr_float_set_lift(d->cpr, MSL_FMT_QAM32, twin_shift >= 0 ? twin_shift : 3,
                             twin_limit >= 0 ? twin_limit : 56);
  }
  return d;
}

static void ideal_destroy(pen_ideal_t *d) {
  if (!d) return;
  if (d->ingest) msl_ingest_float_destroy(d->ingest);
  if (d->timing) msl_timing_float_destroy(d->timing);
  if (d->cdc) msl_cdc_float_destroy(d->cdc);
  if (d->equalizer) msl_equalizer_float_destroy(d->equalizer);
  if (d->freq) msl_freq_float_destroy(d->freq);
  if (d->cpr) msl_cpr_float_destroy(d->cpr);
  free(d);
}

/* Bench of one curve */
typedef struct {
  const pen_case_t *tc;
  int p;
  msl_geom_t geom;
  msl_rx_model_t *model;
  pen_ideal_t *ideal;
  msl_channel_t *channel;
  msl_rx_in_t in;
  msl_rx_out_t out;
  msl_channel_out_t block;
  long long cycle;
  int rst_n;
  int apb_errors;

  int tx_label[PEN_SF_RING][MSL_SF_LEN][2];
  int tx_payload[PEN_SF_RING][MSL_SF_LEN];
  long long tx_sf;
  int tx_last_pos;

  /* Labels decided from the frame output, by block index */
  int frame_label[256][2][MSL_P_MAX];
  int frame_symbol[256][2][2 * MSL_P_MAX];
  int eq_symbol[256][2][2 * MSL_P_MAX];
  double fit_error[2];
  double fit_signal[2];
  double fit_gain[2];
  double fit_phase[2];
  long long fit_count[2];
  long long slip_blocks;
  long long slip_errors;
  long long turned_errors;
  long long sub_errors;
  long long genie_errors[2];
  long long genie_bits;
  long long gain_errors;
  double axis_turn;
  double input_power;
  long long input_samples;
  int label_of_point[64];
  int point_of_label[64];
  int point_re[64];
  int point_im[64];
  int point_at[16][16];

  long long rx_sf;
  long long sf_offset;
  int matched;
  int counting;
  long long beats;
  long long first_beat;
  long long bits;
  long long errors;
  long long ideal_errors;
} pen_bench_t;

static void record_tx(pen_bench_t *b) {
  int k;
  for (k = 0; k < b->p; k++) {
    int pos = (b->block.info[k] >> MSL_INFO_SFPOS_LSB) & (MSL_SF_LEN - 1);
    int slot;
    if (pos < b->tx_last_pos) {
      b->tx_sf++;
      slot = (int)(b->tx_sf % PEN_SF_RING);
      memset(b->tx_payload[slot], 0, sizeof(b->tx_payload[slot]));
    }
    b->tx_last_pos = pos;
    slot = (int)(b->tx_sf % PEN_SF_RING);
    b->tx_label[slot][pos][0] = b->block.bits_x[k];
    b->tx_label[slot][pos][1] = b->block.bits_y[k];
    b->tx_payload[slot][pos] = b->block.info[k] & 1;
  }
}

/* Nearest point of the format, the decision of a max-log demapper */
static int decide_label(const pen_bench_t *b, int re, int im) {
  int fmt = b->tc->fmt, g = msl_channel_grid(fmt), m = format_largest[fmt];
  int n_re = 2 * (int)floor(re / (2.0 * g)) + 1, n_im = 2 * (int)floor(im / (2.0 * g)) + 1;
  if (n_re > m) n_re = m;
  if (n_re < -m) n_re = -m;
  if (n_im > m) n_im = m;
  if (n_im < -m) n_im = -m;
  if (fmt == MSL_FMT_QAM32 && abs(n_re) == 5 && abs(n_im) == 5) {
    if (abs(re) >= abs(im)) n_im = n_im > 0 ? 3 : -3;
    else n_re = n_re > 0 ? 3 : -3;
  }
  return b->label_of_point[b->point_at[n_re + 7][n_im + 7]];
}

static void record_frame(pen_bench_t *b) {
  const msl_rx_probe_t *probe = msl_rx_probe(b->model);
  int tag = probe->frame.frm_tag, bidx, k;

  /* Sum the power of the equalizer input */
  if (b->counting && ((probe->cdc.cdc_tag >> MSL_TAG_VALID) & 1)) {
    for (k = 0; k < 4 * b->p; k++)
      b->input_power += (double)probe->cdc.cdc_x[k] * probe->cdc.cdc_x[k] +
                        (double)probe->cdc.cdc_y[k] * probe->cdc.cdc_y[k];
    b->input_samples += 4 * b->p;
  }
  if (!((tag >> MSL_TAG_VALID) & 1)) return;
  bidx = (tag >> MSL_TAG_BIDX_LSB) & ((1 << MSL_W_BIDX) - 1);
  if ((probe->equalizer.eq_tag >> MSL_TAG_VALID) & 1) {
    int eq_bidx = (probe->equalizer.eq_tag >> MSL_TAG_BIDX_LSB) & ((1 << MSL_W_BIDX) - 1);
    memcpy(b->eq_symbol[eq_bidx][0], probe->equalizer.eq_x, sizeof(int) * 2 * b->p);
    memcpy(b->eq_symbol[eq_bidx][1], probe->equalizer.eq_y, sizeof(int) * 2 * b->p);
  }
  memcpy(b->frame_symbol[bidx][0], probe->frame.frm_x, sizeof(int) * 2 * b->p);
  memcpy(b->frame_symbol[bidx][1], probe->frame.frm_y, sizeof(int) * 2 * b->p);
  for (k = 0; k < b->p; k++) {
    b->frame_label[bidx][0][k] = decide_label(b, probe->frame.frm_x[2 * k], probe->frame.frm_x[2 * k + 1]);
    b->frame_label[bidx][1][k] = decide_label(b, probe->frame.frm_y[2 * k], probe->frame.frm_y[2 * k + 1]);
  }
}

static int beat_hard(const uint32_t *tdata, int slot_index, int slots, int bit) {
  int pos = (slot_index * slots + bit) * MSL_W_LLR + MSL_W_LLR - 1;
  return (int)((tdata[pos / 32] >> (pos % 32)) & 1);
}

static int popcount(int value) {
  int n = 0;
  while (value) {
    n += value & 1;
    value >>= 1;
  }
  return n;
}

/* Errors of one beat against one sent superframe, from the LLR signs and from the frame output */
static long long beat_errors(const pen_bench_t *b, long long tx_sf, int bidx, long long *symbols,
                             long long *ideal_errors) {
  int slot = (int)(((tx_sf % PEN_SF_RING) + PEN_SF_RING) % PEN_SF_RING);
  const uint32_t *tdata = b->out.m_axis_tdata, *tuser = b->out.m_axis_tuser;
  int bits = format_bits[b->tc->fmt];
  long long errors = 0;
  int m, i;
  *symbols = 0;
  *ideal_errors = 0;
  for (m = 0; m < 2 * b->p; m++) {
    int pos = bidx * b->p + m / 2, sent = b->tx_label[slot][pos][m % 2];
    if (!((tuser[m / 32] >> (m % 32)) & 1)) continue;
    (*symbols)++;
    if (!b->tx_payload[slot][pos]) {
      errors += bits;
      *ideal_errors += bits;
      continue;
    }
    for (i = 0; i < bits; i++)
      if (beat_hard(tdata, m, b->geom.llr_slots, i) != ((sent >> i) & 1)) errors++;
    *ideal_errors += popcount(b->frame_label[bidx][m % 2][m / 2] ^ sent);
  }
  return errors;
}

/* Error left after one least-squares complex gain per sub-block, against the sent symbols */
static void fit_sub_blocks(pen_bench_t *b, int which, const int *symbol, int slot, int bidx, int pol) {
  int g = msl_channel_grid(b->tc->fmt), j, k;
  for (j = 0; j < b->p / MSL_SUB_LEN; j++) {
    double sr = 0, si = 0, xx = 0, yy = 0, hr, hi, error = 0;
    long long decided = 0;
    for (k = j * MSL_SUB_LEN; k < (j + 1) * MSL_SUB_LEN; k++) {
      int pos = bidx * b->p + k, sent = b->tx_label[slot][pos][pol], point = b->point_of_label[sent];
      double xr = (double)g * b->point_re[point], xi = (double)g * b->point_im[point];
      if (!b->tx_payload[slot][pos]) continue;
      decided += popcount(decide_label(b, symbol[2 * k], symbol[2 * k + 1]) ^ sent);
      sr += symbol[2 * k] * xr + symbol[2 * k + 1] * xi;
      si += symbol[2 * k + 1] * xr - symbol[2 * k] * xi;
      xx += xr * xr + xi * xi;
      yy += (double)symbol[2 * k] * symbol[2 * k] + (double)symbol[2 * k + 1] * symbol[2 * k + 1];
    }
    hr = sr / xx;
    hi = si / xx;
    error = yy - (sr * sr + si * si) / xx;

    /* Decide again after dividing the sub-block by its data-aided gain */
    {
      double norm = hr * hr + hi * hi, c = norm > 0 ? hr / norm : 1.0, sn = norm > 0 ? hi / norm : 0.0;
      for (k = j * MSL_SUB_LEN; k < (j + 1) * MSL_SUB_LEN; k++) {
        int pos = bidx * b->p + k, sent = b->tx_label[slot][pos][pol];
        double re = symbol[2 * k] * c + symbol[2 * k + 1] * sn, im = symbol[2 * k + 1] * c - symbol[2 * k] * sn;
        if (!b->tx_payload[slot][pos]) continue;
        b->genie_errors[which] += popcount(decide_label(b, (int)floor(re + 0.5), (int)floor(im + 0.5)) ^ sent);
        if (which == 1) b->genie_bits += format_bits[b->tc->fmt];
      }
    }

    /* Decide again after dividing the frame output by the mean gain of the sub-blocks so far */
    if (which == 1) {
      double mean = b->fit_count[1] ? b->fit_gain[1] / b->fit_count[1] : 1.0;
      for (k = j * MSL_SUB_LEN; k < (j + 1) * MSL_SUB_LEN; k++) {
        int pos = bidx * b->p + k, sent = b->tx_label[slot][pos][pol];
        if (!b->tx_payload[slot][pos]) continue;
        b->gain_errors += popcount(decide_label(b, (int)floor(symbol[2 * k] / mean + 0.5),
                                                (int)floor(symbol[2 * k + 1] / mean + 0.5)) ^ sent);
      }
    }
    b->fit_error[which] += error / (hr * hr + hi * hi);
    b->fit_signal[which] += xx;

    /* Sort decision errors by the turn of their sub-block, past 45 degrees a slip and past 6 turned */
    {
      double turn = atan2(hi, hr);
      if (which == 1) {
        b->sub_errors += decided;
        if (fabs(turn) > M_PI / 4) {
          b->slip_blocks++;
          b->slip_errors += decided;
        } else if (fabs(turn) > M_PI / 30) {
          b->turned_errors += decided;
        }
      }

      /* Fold the turn into one quarter, so a slip adds no phase error */
      turn -= (M_PI / 2) * floor(turn / (M_PI / 2) + 0.5);
      if (which == 0) b->axis_turn += fabs(turn);
      b->fit_gain[which] += sqrt(hr * hr + hi * hi);
      b->fit_phase[which] += turn * turn;
      b->fit_count[which]++;
    }
  }
}

static void count_beat(pen_bench_t *b) {
  int lsb = 2 * b->p;
  int bidx = (int)msl_cfg_field(b->out.m_axis_tuser, lsb + 2, MSL_W_BIDX);
  int sfs = (int)msl_cfg_field(b->out.m_axis_tuser, lsb + 2 + MSL_W_BIDX, 1);
  long long symbols, errors, ideal_errors;

  b->beats++;
  if (sfs) b->rx_sf++;
  if (b->rx_sf < 0) return;
  if (!b->matched) {
    long long best = -1, best_errors = 0, candidate;
    for (candidate = b->tx_sf; candidate >= 0 && candidate > b->tx_sf - PEN_SF_RING + 1; candidate--) {
      long long e = beat_errors(b, candidate, bidx, &symbols, &ideal_errors);
      if (best < 0 || e < best_errors) {
        best = candidate;
        best_errors = e;
      }
    }

    /* Pair on a beat that carries payload, because sync-word blocks fit every superframe */
    if (best < 0 || symbols == 0) return;
    b->sf_offset = best - b->rx_sf;
    b->matched = 1;
  }
  if (!b->counting) return;
  errors = beat_errors(b, b->rx_sf + b->sf_offset, bidx, &symbols, &ideal_errors);
  {
    long long sf = b->rx_sf + b->sf_offset;
    int slot = (int)(((sf % PEN_SF_RING) + PEN_SF_RING) % PEN_SF_RING), pol;
    if (bidx * b->p >= MSL_SYNC_LEN)
      for (pol = 0; pol < 2; pol++) {
        fit_sub_blocks(b, 0, b->eq_symbol[bidx][pol], slot, bidx, pol);
        fit_sub_blocks(b, 1, b->frame_symbol[bidx][pol], slot, bidx, pol);
      }
  }
  b->errors += errors;
  b->ideal_errors += ideal_errors;
  b->bits += symbols * format_bits[b->tc->fmt];
}

static void bench_cycle(pen_bench_t *b) {
  int k;
  b->in.rst_n = b->rst_n;
  b->in.apb_rst_n = b->rst_n;
  b->in.m_axis_tready = 1;
  b->in.adc_valid = 1;
  for (k = 0; k < b->geom.s; k++) {
    b->in.adc_xi[k] = b->block.adc[MSL_LANE_XI][k];
    b->in.adc_xq[k] = b->block.adc[MSL_LANE_XQ][k];
    b->in.adc_yi[k] = b->block.adc[MSL_LANE_YI][k];
    b->in.adc_yq[k] = b->block.adc[MSL_LANE_YQ][k];
  }
  msl_rx_step(b->model, &b->in, &b->out);
  b->cycle++;
  record_frame(b);
  if (b->out.m_axis_tvalid) {
    if (b->first_beat < 0) b->first_beat = b->cycle;
    count_beat(b);
  }
  msl_channel_step(b->channel, b->out.synth_freq_corr, &b->block);
  record_tx(b);
}

static void bench_step(void *bench) { bench_cycle((pen_bench_t *)bench); }

static int bench_apb(pen_bench_t *b, int write, uint32_t addr, uint32_t data, uint32_t *rdata) {
  int err = msl_harness_apb(&b->in, &b->out, bench_step, b, write, addr, data, rdata);
  if (err) b->apb_errors++;
  return err;
}

static void reg_write(pen_bench_t *b, uint32_t addr, uint32_t data) { bench_apb(b, 1, addr, data, NULL); }

static void run_cycles(pen_bench_t *b, long long count) {
  while (count-- > 0) bench_cycle(b);
}

static void bus_write(void *bench, uint32_t addr, uint32_t data) {
  reg_write((pen_bench_t *)bench, addr, data);
}

static uint32_t bus_read(void *bench, uint32_t addr) {
  uint32_t value = 0;
  bench_apb((pen_bench_t *)bench, 0, addr, 0, &value);
  return value;
}

static void bus_run(void *bench, long long count) { run_cycles((pen_bench_t *)bench, count); }

static void program_receiver(pen_bench_t *b) {
  msl_harness_bus_t bus = {b, bus_write, bus_read, bus_run};
  msl_harness_start_t start;
  start.p = b->p;
  start.geom = &b->geom;
  start.channel = msl_channel_config(b->channel);
  start.cd_span = b->tc->cd_span;
  start.skew = b->tc->skew;
  start.mode = (uint32_t)b->tc->fmt | ((uint32_t)b->tc->window_code << 4);
  start.llr_scale = (uint32_t)b->tc->llr_scale * 0x01010101u;
  start.timing_kp = timing_kp(b->p);
  msl_harness_program(&bus, &start, &settings);
}

static void program_tracking(pen_bench_t *b) {
  msl_harness_bus_t bus = {b, bus_write, bus_read, bus_run};
  int kc = b->tc->track_kc, mu = b->tc->track_mu_dd;

  /* Stage the tracking KC and step with the timing gain, or commit them alone as the top-level test does */
  if (kc >= 0) reg_write(b, MSL_CFG_FRQ, (uint32_t)kc | (settings.frq_kp << 8) | (settings.frq_ki << 16));
  if (mu >= 0) reg_write(b, MSL_CFG_EQ, settings.mu_cma | (settings.mu_rde << 8) | ((uint32_t)mu << 16));
  if (msl_harness_track(&bus, MSL_HARNESS_RELOCK_DWELL, &settings, track_kp, timing_kp(b->p)) < 0 &&
      (kc >= 0 || mu >= 0))
    reg_write(b, MSL_COMMIT_SF, bus_read(b, MSL_SF_COUNT) + 2);
}

static pen_bench_t *bench_new(const pen_case_t *tc) {
  pen_bench_t *b = (pen_bench_t *)calloc(1, sizeof(*b));
  msl_channel_cfg_t cfg;
  int ci[64], cq[64], n, k;
  if (!b || msl_geom_init(&b->geom, tc->p) != 0) return NULL;
  b->tc = tc;
  b->p = tc->p;
  msl_channel_defaults(&cfg, tc->p);
  cfg.seed = tc->seed;
  cfg.cd_ps_nm = msl_harness_span_dispersion(tc->p, tc->cd_span);
  cfg.pol_theta = tc->pol_theta;
  cfg.pol_phase = tc->pol_phase;
  for (k = 0; k < 4; k++) cfg.skew[k] = tc->skew[k];
  cfg.cfo_hz = tc->cfo_hz;
  cfg.clock_ppm = tc->clock_ppm;
  cfg.linewidth_hz = tc->linewidth_hz;
  cfg.awgn_on = 1;
  cfg.esn0_db = tc->acquire_esn0;
  cfg.format = tc->fmt;
  if (tc->adc_gain > 0.0) cfg.adc_gain = tc->adc_gain;
  b->model = msl_rx_create(tc->p);
  b->channel = msl_channel_create(&cfg);
  if (!b->model || !b->channel) return NULL;
  if (tc->start_symbol) msl_channel_set(b->channel, "start_symbol", tc->start_symbol);
  if ((tc->ideal & ~(unsigned)PEN_DEMAP) || tc->freeze) {
    b->ideal = ideal_create(tc->p, tc->fmt, tc->ideal, tc->cfo_hz);
    if (!b->ideal) return NULL;
    msl_rx_set_hook(b->model, ideal_hook, b->ideal);
  }

  /* Point lookup of the decisions */
  n = msl_channel_points(tc->fmt, ci, cq);
  for (k = 0; k < n; k++) {
    b->point_at[ci[k] + 7][cq[k] + 7] = k;
    b->label_of_point[k] = cfg.label[tc->fmt][k];
    b->point_of_label[cfg.label[tc->fmt][k]] = k;
    b->point_re[k] = ci[k];
    b->point_im[k] = cq[k];
  }
  b->tx_sf = -1;
  b->tx_last_pos = MSL_SF_LEN;
  b->rx_sf = -1;
  b->first_beat = -1;
  msl_channel_step(b->channel, 0, &b->block);
  record_tx(b);
  return b;
}

static void bench_free(pen_bench_t *b) {
  if (!b) return;
  if (b->model) msl_rx_destroy(b->model);
  if (b->channel) msl_channel_destroy(b->channel);
  ideal_destroy(b->ideal);
  free(b);
}

static void describe_ideal(unsigned ideal, char *text) {
  int k;
  text[0] = 0;
  for (k = 0; k < PEN_STAGES; k++) {
    if (!((ideal >> k) & 1)) continue;
    if (text[0]) strcat(text, "+");
    strcat(text, stage_name[k]);
  }
  if (!text[0]) strcpy(text, "none");
}

/* Wait for LLRs, returning the symbols since start or -1 */
static long long wait_lock(pen_bench_t *b, long long start, long long limit) {
  b->first_beat = -1;
  while (b->first_beat < 0) {
    if ((b->cycle - start) * b->p > limit) return -1;
    run_cycles(b, 128);
  }
  return (b->first_beat - start) * b->p;
}

/* Cold start once, then score every Es/N0 point of the case */
static int pen_run(const pen_case_t *tc) {
  pen_bench_t *b = bench_new(tc);
  clock_t begin = clock();
  char ideal[96];
  long long acquired;
  int k, fails = 0;

  describe_ideal(tc->ideal, ideal);
  if (!b) {
    printf("FAIL bench of %s P=%d not created\n", format_name[tc->fmt], tc->p);
    return 1;
  }
  printf("curve P=%d format=%s channel=%s ideal=%s: cold start at Es/N0 %.2f dB\n", tc->p,
         format_name[tc->fmt], tc->channel, ideal, tc->acquire_esn0);
  if (twin_taps) printf("  equalizer twin with %d taps\n", twin_taps);
  if (settings.cd_margin_hz < 0.0) printf("  dispersion bank passes every bin\n");
  else if (settings.cd_margin_hz != 2.5e9)
    printf("  dispersion bank passband %.2f GHz beyond the signal edge\n", settings.cd_margin_hz / 1e9);
  b->rst_n = 0;
  run_cycles(b, PEN_RESET_CYCLES);
  b->rst_n = 1;
  program_receiver(b);
  acquired = wait_lock(b, 0, PEN_ACQUIRE_LIMIT);
  if (acquired < 0) {
    printf("FAIL curve P=%d format=%s channel=%s ideal=%s: no valid LLR within %lld symbols\n", tc->p,
           format_name[tc->fmt], tc->channel, ideal, PEN_ACQUIRE_LIMIT);
    bench_free(b);
    return 1;
  }
  printf("  first valid LLR %lld symbols after reset, settling %lld blocks\n", acquired,
         tc->settle_blocks > 0 ? tc->settle_blocks : (long long)tc->settle_superframes * b->geom.blocks_per_sf);
  program_tracking(b);
  run_cycles(b, tc->settle_blocks > 0 ? tc->settle_blocks
                                      : (long long)tc->settle_superframes * b->geom.blocks_per_sf);
  if (tc->freeze) {
    printf("  equalizer held from here\n");
    b->ideal->freeze_now = 1;
  }

  for (k = 0; k < tc->points; k++) {
    long long losses = 0, superframes = 0;
    msl_channel_set(b->channel, "esn0_db", tc->esn0[k]);
    run_cycles(b, (long long)tc->step_superframes * b->geom.blocks_per_sf);
    b->matched = 0;
    b->rx_sf = -1;
    b->bits = b->errors = b->ideal_errors = 0;
    memset(b->fit_error, 0, sizeof(b->fit_error));
    memset(b->fit_signal, 0, sizeof(b->fit_signal));
    memset(b->fit_gain, 0, sizeof(b->fit_gain));
    memset(b->fit_phase, 0, sizeof(b->fit_phase));
    memset(b->fit_count, 0, sizeof(b->fit_count));
    b->slip_blocks = b->slip_errors = b->turned_errors = b->sub_errors = 0;
    b->genie_errors[0] = b->genie_errors[1] = b->genie_bits = b->gain_errors = 0;
    b->axis_turn = 0.0;
    b->input_power = 0.0;
    b->input_samples = 0;
    b->counting = 1;
    while (superframes < tc->max_superframes &&
           (superframes < tc->min_superframes || b->errors < tc->target_errors)) {
      int block;
      for (block = 0; block < b->geom.blocks_per_sf; block++) {
        bench_cycle(b);
        if (!msl_rx_probe(b->model)->ctrl.seq_llr_en && b->first_beat >= 0) {
          losses++;
          b->counting = 0;
          if (wait_lock(b, b->cycle, PEN_ACQUIRE_LIMIT) < 0) break;
          b->matched = 0;
          b->rx_sf = -1;
          b->counting = 1;
        }
      }
      superframes++;
    }
    b->counting = 0;
    printf("point P=%d format=%s channel=%s ideal=%s esn0=%.2f bits=%lld errors=%lld "
           "ideal_demap_errors=%lld superframes=%lld losses=%lld mer_eq=%.2f mer_frame=%.2f "
           "gain_eq=%.4f gain_frame=%.4f phase_rms=%.2f slip_blocks=%lld/%lld slip_errors=%lld "
           "turned_errors=%lld sub_errors=%lld axis_turn=%.1f eq_input_power=%.0f "
           "genie_eq_errors=%lld genie_frame_errors=%lld genie_bits=%lld gain_errors=%lld\n",
           tc->p, format_name[tc->fmt], tc->channel, ideal, tc->esn0[k], b->bits, b->errors,
           b->ideal_errors, superframes, losses,
           b->fit_error[0] > 0 ? 10 * log10(b->fit_signal[0] / b->fit_error[0]) : 99.0,
           b->fit_error[1] > 0 ? 10 * log10(b->fit_signal[1] / b->fit_error[1]) : 99.0,
           b->fit_count[0] ? b->fit_gain[0] / b->fit_count[0] : 0.0,
           b->fit_count[1] ? b->fit_gain[1] / b->fit_count[1] : 0.0,
           b->fit_count[1] ? sqrt(b->fit_phase[1] / b->fit_count[1]) * 180.0 / M_PI : 0.0, b->slip_blocks,
           b->fit_count[1], b->slip_errors, b->turned_errors, b->sub_errors,
           b->fit_count[0] ? b->axis_turn / b->fit_count[0] * 180.0 / M_PI : 0.0,
           b->input_samples ? b->input_power / b->input_samples : 0.0, b->genie_errors[0], b->genie_errors[1],
           b->genie_bits, b->gain_errors);
    if (b->bits == 0) fails++;
  }
  printf("  %.1f s of model time, %d APB errors\n", (double)(clock() - begin) / CLOCKS_PER_SEC,
         b->apb_errors);
  if (b->apb_errors) fails++;

  /* A block that the stand-in could not match would leave the fixed output in its place */
  if (b->ideal && b->ideal->cpr_misses) {
    printf("FAIL carrier recovery stand-in missed %lld valid blocks\n", b->ideal->cpr_misses);
    fails++;
  }
  bench_free(b);
  return fails;
}

/* Channel of a named case: AWGN alone, or the acceptance channel with every impairment */
static const double acceptance_skew[4] = {0.0, 0.25, -0.375, 0.125};

static void pen_channel(pen_case_t *tc, const char *name) {
  int k;
  tc->channel = name;
  tc->cfo_hz = tc->clock_ppm = tc->cd_span = tc->pol_theta = tc->pol_phase = tc->linewidth_hz = 0.0;
  for (k = 0; k < 4; k++) tc->skew[k] = 0.0;
  if (!strcmp(name, "phase")) tc->linewidth_hz = 200e3;
  if (!strcmp(name, "accept")) {
    tc->cfo_hz = 1.0e9;
    tc->clock_ppm = 20.0;
    tc->cd_span = 1.0;
    tc->pol_theta = 0.6;
    tc->pol_phase = 1.1;
    for (k = 0; k < 4; k++) tc->skew[k] = acceptance_skew[k];
    tc->linewidth_hz = 200e3;
  }
}

static int parse_stages(const char *text, unsigned *ideal) {
  char copy[128], *token;
  int k;
  *ideal = 0;
  strncpy(copy, text, sizeof(copy) - 1);
  copy[sizeof(copy) - 1] = 0;
  for (token = strtok(copy, "+,"); token; token = strtok(NULL, "+,")) {
    if (!strcmp(token, "none")) continue;
    if (!strcmp(token, "all")) {
      *ideal |= PEN_INGEST | PEN_TIMING | PEN_CDC | PEN_EQUALIZER | PEN_FREQ_TWIN | PEN_CPR | PEN_DEMAP;
      continue;
    }
    for (k = 0; k < PEN_STAGES; k++)
      if (!strcmp(token, stage_name[k])) break;
    if (k == PEN_STAGES) return -1;
    *ideal |= 1u << k;
    if ((1u << k) == PEN_CPR_DD || (1u << k) == PEN_CPR_DD2) *ideal |= PEN_CPR;
  }
  return 0;
}

static int pen_override(pen_case_t *tc, const char *text) {
  char name[64], value[128];
  double number;
  int k;
  if (sscanf(text, "%63[^=]=%127s", name, value) != 2) return -1;
  number = atof(value);
  if (!strcmp(name, "channel")) {
    static const char *const names[3] = {"awgn", "phase", "accept"};
    for (k = 0; k < 3; k++)
      if (!strcmp(value, names[k])) break;
    if (k == 3) return -1;
    pen_channel(tc, names[k]);
  } else if (!strcmp(name, "format")) tc->fmt = (int)number & 3;
  else if (!strcmp(name, "ideal")) return parse_stages(value, &tc->ideal);
  else if (!strcmp(name, "esn0")) {
    char *cursor = value;
    tc->points = 0;
    while (*cursor && tc->points < PEN_MAX_POINTS) {
      tc->esn0[tc->points++] = strtod(cursor, &cursor);
      if (*cursor == ',') cursor++;
      else break;
    }
  } else if (!strcmp(name, "acquire")) tc->acquire_esn0 = number;
  else if (!strcmp(name, "cfo")) tc->cfo_hz = number * 1e9;
  else if (!strcmp(name, "ppm")) tc->clock_ppm = number;
  else if (!strcmp(name, "cd")) tc->cd_span = number;
  else if (!strcmp(name, "theta")) tc->pol_theta = number;
  else if (!strcmp(name, "linewidth")) tc->linewidth_hz = number;
  else if (!strcmp(name, "skew")) {
    for (k = 0; k < 4; k++) tc->skew[k] = number * acceptance_skew[k];
  } else if (!strcmp(name, "delay")) {
    for (k = 0; k < 4; k++) tc->skew[k] += number;
  } else if (!strcmp(name, "seed")) tc->seed = (uint32_t)number;
  else if (!strcmp(name, "settle")) tc->settle_superframes = (int)number;
  else if (!strcmp(name, "step")) tc->step_superframes = (int)number;
  else if (!strcmp(name, "min")) tc->min_superframes = (int)number;
  else if (!strcmp(name, "max")) tc->max_superframes = (int)number;
  else if (!strcmp(name, "errors")) tc->target_errors = (long long)number;
  else if (!strcmp(name, "scale")) tc->llr_scale = (int)number;
  else if (!strcmp(name, "window")) tc->window_code = (int)number;
  else if (!strcmp(name, "adc_gain")) tc->adc_gain = number;
  else if (!strcmp(name, "exact_seed")) tc->exact_seed = (int)number;
  else if (!strcmp(name, "start_symbol")) tc->start_symbol = (int)number;
  else if (!strcmp(name, "track_kc")) tc->track_kc = (int)number;
  else if (!strcmp(name, "track_mu_dd")) tc->track_mu_dd = (int)number;
  else if (!strcmp(name, "settle_blocks")) tc->settle_blocks = (long long)number;
  else if (!strcmp(name, "freeze")) tc->freeze = (int)number;
  else if (!strcmp(name, "mu_dd")) settings.mu_dd = (uint32_t)number;
  else if (!strcmp(name, "taps")) twin_taps = (int)number;
  else if (!strcmp(name, "cd_margin")) settings.cd_margin_hz = number * 1e9;
  else if (!strcmp(name, "kp")) cold_kp = (int)number;
  else if (!strcmp(name, "track_kp")) track_kp = (int)number;
  else if (!strcmp(name, "passes")) twin_passes = (int)number;
  else if (!strcmp(name, "lift")) twin_shift = (int)number;
  else if (!strcmp(name, "limit")) twin_limit = (int)number;
  else if (!strcmp(name, "ki")) settings.tim_ki = (uint32_t)number;
  else if (!strcmp(name, "kc")) settings.frq_kc = (uint32_t)number;
  else if (!strcmp(name, "fkp")) settings.frq_kp = (uint32_t)number;
  else if (!strcmp(name, "fki")) settings.frq_ki = (uint32_t)number;
  else return -1;
  return 0;
}

int main(int argc, char **argv) {
  pen_case_t tc;
  int k, fails;
  setvbuf(stdout, NULL, _IOLBF, 0);
  memset(&tc, 0, sizeof(tc));
  tc.p = argc > 1 ? atoi(argv[1]) : 64;
  tc.seed = 1000;
  tc.settle_superframes = 8;
  tc.step_superframes = 1;
  tc.min_superframes = 2;
  tc.max_superframes = 16;
  tc.target_errors = 200;
  tc.llr_scale = 63;
  tc.window_code = 2;
  tc.points = 1;
  tc.esn0[0] = 20.0;
  tc.track_kc = -1;
  tc.track_mu_dd = -1;
  pen_channel(&tc, "awgn");
  for (k = 2; k < argc; k++) {
    if (pen_override(&tc, argv[k]) != 0) {
      printf("TEST FAILED: unknown setting %s\n", argv[k]);
      return 2;
    }
  }
  if (tc.p != 128 && tc.p != 64 && tc.p != 32) {
    printf("TEST FAILED: P must be 128, 64 or 32\n");
    return 2;
  }
  if (tc.p == 64 && tc.fmt == MSL_FMT_QAM64) {
    printf("TEST FAILED: the small build has no 64QAM\n");
    return 2;
  }
  if (twin_taps && !(tc.ideal & PEN_EQUALIZER)) {
    printf("TEST FAILED: taps sets the equalizer twin, so ideal must hold equalizer\n");
    return 2;
  }
  if (tc.acquire_esn0 == 0.0) tc.acquire_esn0 = tc.esn0[0];
  if (!tc.exact_seed) tc.seed += (uint32_t)(tc.p * 7 + tc.fmt * 101);
  fails = pen_run(&tc);
  printf("%s\n", fails ? "TEST FAILED" : "TEST PASSED");
  return fails ? 1 : 0;
}
