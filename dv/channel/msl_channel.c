/* Coherent channel generator */
#include "msl_channel.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define SPEED_OF_LIGHT 299792458.0
#define FILTER_FFT 8192
#define FILTER_CHUNK 4096
#define FILTER_DELAY ((FILTER_FFT - FILTER_CHUNK) / 2)
#define RING_BITS 15
#define RING_SIZE (1 << RING_BITS)
#define RING_MASK (RING_SIZE - 1)
#define INTERP_HALF 16
#define WINDOW_POINTS 4096
#define SYNTH_FIFO 256

typedef struct {
  uint64_t state[4];
  int have_spare;
  double spare;
} rng_t;

struct msl_channel {
  msl_channel_cfg_t cfg;
  msl_geom_t geom;

  rng_t rng_noise;
  rng_t rng_phase;
  uint32_t prbs[2];

  /* Transmit record, one entry per symbol */
  long long next_symbol;
  int *rec_coord;
  int *rec_bits;
  int *rec_info;

  /* Shaping and dispersion filter */
  double *filter_re;
  double *filter_im;
  double *hist_re[2];
  double *hist_im[2];
  double *work_re;
  double *work_im;
  long long filtered_end;

  /* Received field after rotation and LO, centred time base */
  double *ring[4];

  double lo_phase;
  double noise_phase;

  /* Sampling clock */
  double position;
  long long adc_index;
  int synth_fifo[SYNTH_FIFO];
  int synth_head;
  double synth_ppm;
  double window[WINDOW_POINTS + 1];

  /* Scheduled quadrant steps and the phase they left on each polarization */
  long long slip_symbol[MSL_CHANNEL_SLIPS];
  int slip_turn[MSL_CHANNEL_SLIPS];
  int slip_pols[MSL_CHANNEL_SLIPS];
  int slip_count;
  int slips_sent;
  double slip_phase[2];

  /* Phase ramp of Y against X */
  double y_drift;

  /* Pilot errors sent */
  long long pilots_sent;
  long long pilot_errors[2];
};

/* Random numbers */
static uint64_t splitmix(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static void rng_seed(rng_t *rng, uint64_t seed) {
  int i;
  for (i = 0; i < 4; i++) rng->state[i] = splitmix(&seed);
  rng->have_spare = 0;
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t rng_next(rng_t *rng) {
  uint64_t *s = rng->state;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double rng_uniform(rng_t *rng) { return (double)(rng_next(rng) >> 11) * (1.0 / 9007199254740992.0); }

static double rng_gauss(rng_t *rng) {
  double u, v, r;
  if (rng->have_spare) {
    rng->have_spare = 0;
    return rng->spare;
  }
  do {
    u = 2.0 * rng_uniform(rng) - 1.0;
    v = 2.0 * rng_uniform(rng) - 1.0;
    r = u * u + v * v;
  } while (r >= 1.0 || r == 0.0);
  r = sqrt(-2.0 * log(r) / r);
  rng->spare = v * r;
  rng->have_spare = 1;
  return u * r;
}

/* Payload bits from PRBS31 (x^31 + x^28 + 1) */
static int prbs_bit(uint32_t *state) {
  int bit = (int)(((*state >> 30) ^ (*state >> 27)) & 1u);
  *state = ((*state << 1) | (uint32_t)bit) & 0x7fffffffu;
  return bit;
}

/* Constellations */
int msl_channel_grid(int format) {
  static const int grid[4] = {MSL_GRID_QPSK, MSL_GRID_QAM16, MSL_GRID_QAM32, MSL_GRID_QAM64};
  return grid[format & 3];
}

int msl_channel_points(int format, int *coord_i, int *coord_q) {
  int side, count = 0, row, col;
  switch (format & 3) {
    case MSL_FMT_QPSK: side = 2; break;
    case MSL_FMT_QAM16: side = 4; break;
    case MSL_FMT_QAM32: side = 6; break;
    default: side = 8; break;
  }

  /* Rows from the most negative Q, columns from the most negative I */
  for (row = 0; row < side; row++) {
    for (col = 0; col < side; col++) {
      int ci = 2 * col - side + 1;
      int cq = 2 * row - side + 1;
      if (side == 6 && abs(ci) == 5 && abs(cq) == 5) continue;
      coord_i[count] = ci;
      coord_q[count] = cq;
      count++;
    }
  }
  return count;
}

static int bits_per_symbol(int format) {
  static const int bits[4] = {2, 4, 5, 6};
  return bits[format & 3];
}

static double mean_energy(int format) {
  int ci[64], cq[64], n, k;
  double sum = 0.0;
  n = msl_channel_points(format, ci, cq);
  for (k = 0; k < n; k++) sum += (double)(ci[k] * ci[k] + cq[k] * cq[k]);
  return sum / n;
}

static int gray(int value) { return value ^ (value >> 1); }

/* Gray per axis for the square formats, the point index for 32QAM */
static void default_labels(msl_channel_cfg_t *cfg) {
  int format, k;
  for (format = 0; format < 4; format++) {
    int ci[64], cq[64], n = msl_channel_points(format, ci, cq);
    int half_bits = bits_per_symbol(format) / 2;
    for (k = 0; k < n; k++) {
      if (format != MSL_FMT_QAM32) {
        int side = 1 << half_bits;
        cfg->label[format][k] = gray(k % side) | (gray(k / side) << half_bits);
      } else {
        cfg->label[format][k] = k;
      }
    }
  }
}

void msl_channel_pack_labels(const msl_channel_cfg_t *cfg, uint32_t *reg_stg_cfg) {
  static const int offset[4] = {MSL_LBL_QPSK_OFS, MSL_LBL_QAM16_OFS, MSL_LBL_QAM32_OFS,
                                MSL_LBL_QAM64_OFS};
  int format, k;
  for (format = 0; format < 4; format++) {
    int ci[64], cq[64], n = msl_channel_points(format, ci, cq), b = bits_per_symbol(format);
    for (k = 0; k < n; k++)
      msl_cfg_set_field(reg_stg_cfg, MSL_CFG_DMP_LABEL_LSB + offset[format] + b * k, b,
                        (uint32_t)cfg->label[format][k]);
  }
}

/* Frame bit sequence of one polarization, x^15 + x^14 + 1 */
static int frame_bit(int pol, int index) {
  static int bits[2][640];
  static int ready;
  if (!ready) {
    int which, k;
    for (which = 0; which < 2; which++) {
      uint32_t state = which ? 0x1234u : 0x4d2bu;
      for (k = 0; k < 640; k++) {
        uint32_t feedback = ((state >> 14) ^ (state >> 13)) & 1u;
        bits[which][k] = (int)((state >> 14) & 1u);
        state = ((state << 1) | feedback) & 0x7fffu;
      }
    }
    ready = 1;
  }
  return bits[pol & 1][index];
}

/* Sign bits of a frame symbol as bI | bQ << 1 */
int msl_channel_sync_symbol(int pol, int index) {
  index &= 63;
  return frame_bit(pol, 2 * index) | (frame_bit(pol, 2 * index + 1) << 1);
}

int msl_channel_pilot_symbol(int pol, int period) {
  period &= 255;
  if (period < 2) return msl_channel_sync_symbol(pol, period * MSL_SUB_LEN);
  return frame_bit(pol, 128 + 2 * (period - 2)) | (frame_bit(pol, 129 + 2 * (period - 2)) << 1);
}

int msl_channel_pilot_level(int format) {
  static const int level[4] = {1, 3, 3, 5};
  return level[format & 3];
}

/* Settings */
void msl_channel_defaults(msl_channel_cfg_t *cfg, int p) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->p = p;
  cfg->seed = 1;
  cfg->format = MSL_FMT_QPSK;
  cfg->next_format = -1;
  cfg->frame_on = 1;
  cfg->symbol_rate = p * 480.0e6;
  cfg->wavelength_nm = 1550.0;
  cfg->rolloff = 0.1;
  cfg->esn0_db = 30.0;
  cfg->esn0_step_block = -1;
  cfg->synth_ppm_per_lsb = 1e6 / 17179869184.0;
  cfg->synth_delay = 32;
  cfg->adc_gain = 64.0;
  cfg->signal_on = 1;
  cfg->burst_gain = 1.0;
  cfg->slip_pols = 3;
  cfg->pilot_error_pols = 3;
  default_labels(cfg);
}

static void build_filter(msl_channel_t *ch) {
  int k, n;
  double fs = 2.0 * ch->cfg.symbol_rate;
  double beta = ch->cfg.rolloff;
  double lambda = ch->cfg.wavelength_nm * 1e-9;
  double dispersion = ch->cfg.cd_ps_nm * 1e-3;
  double *re = ch->work_re, *im = ch->work_im;

  /* Frequency response: root-raised-cosine at T = 2 samples, or flat for unshaped symbols,
     times fibre dispersion */
  for (k = 0; k < FILTER_FFT; k++) {
    double f = (double)k / FILTER_FFT;
    double af, shape, phase;
    if (f >= 0.5) f -= 1.0;
    af = fabs(f);
    if (ch->cfg.unshaped) shape = 1.0;
    else if (af <= (1.0 - beta) / 4.0) shape = 2.0;
    else if (af <= (1.0 + beta) / 4.0)
      shape = 1.0 + cos(M_PI * 2.0 / beta * (af - (1.0 - beta) / 4.0));
    else
      shape = 0.0;
    phase = -M_PI * lambda * lambda * dispersion * (f * fs) * (f * fs) / SPEED_OF_LIGHT;
    re[k] = sqrt(shape) * cos(phase);
    im[k] = sqrt(shape) * sin(phase);
  }

  /* Make it causal with FILTER_DELAY samples of delay and a span of FILTER_FFT - FILTER_CHUNK + 1 */
  msl_fft_double(FILTER_FFT, re, im, +1);
  for (n = 0; n < FILTER_FFT; n++) {
    int src = (n - FILTER_DELAY + FILTER_FFT) % FILTER_FFT;
    if (n > FILTER_FFT - FILTER_CHUNK) {
      ch->filter_re[n] = 0.0;
      ch->filter_im[n] = 0.0;
    } else {
      ch->filter_re[n] = re[src] / FILTER_FFT;
      ch->filter_im[n] = im[src] / FILTER_FFT;
    }
  }
  msl_fft_double(FILTER_FFT, ch->filter_re, ch->filter_im, -1);
}

msl_channel_t *msl_channel_create(const msl_channel_cfg_t *cfg) {
  msl_channel_t *ch = (msl_channel_t *)calloc(1, sizeof(msl_channel_t));
  int pol, lane, k;
  if (!ch) return NULL;
  ch->cfg = *cfg;
  if (msl_geom_init(&ch->geom, cfg->p) != 0) {
    free(ch);
    return NULL;
  }

  rng_seed(&ch->rng_noise, (uint64_t)cfg->seed * 3 + 1);
  rng_seed(&ch->rng_phase, (uint64_t)cfg->seed * 3 + 2);
  for (pol = 0; pol < 2; pol++) {
    uint64_t x = (uint64_t)cfg->seed * 7 + (uint64_t)pol + 11;
    ch->prbs[pol] = (uint32_t)(splitmix(&x) & 0x7fffffffu);
    if (ch->prbs[pol] == 0) ch->prbs[pol] = 1;
  }

  ch->rec_coord = (int *)calloc((size_t)RING_SIZE * 4, sizeof(int));
  ch->rec_bits = (int *)calloc((size_t)RING_SIZE * 2, sizeof(int));
  ch->rec_info = (int *)calloc((size_t)RING_SIZE, sizeof(int));
  ch->filter_re = (double *)calloc(FILTER_FFT, sizeof(double));
  ch->filter_im = (double *)calloc(FILTER_FFT, sizeof(double));
  ch->work_re = (double *)calloc(FILTER_FFT, sizeof(double));
  ch->work_im = (double *)calloc(FILTER_FFT, sizeof(double));
  for (pol = 0; pol < 2; pol++) {
    ch->hist_re[pol] = (double *)calloc(FILTER_FFT, sizeof(double));
    ch->hist_im[pol] = (double *)calloc(FILTER_FFT, sizeof(double));
  }
  for (lane = 0; lane < 4; lane++) ch->ring[lane] = (double *)calloc(RING_SIZE, sizeof(double));

  /* Kaiser window for the interpolator, beta 8 */
  for (k = 0; k <= WINDOW_POINTS; k++) {
    double u = 2.0 * k / WINDOW_POINTS - 1.0;
    double arg = 8.0 * sqrt(1.0 - u * u), num = 0.0, den = 0.0, term = 1.0;
    int m;
    for (m = 0; m < 40; m++) {
      if (m > 0) term *= (arg / 2.0) * (arg / 2.0) / ((double)m * m);
      num += term;
    }
    term = 1.0;
    for (m = 0; m < 40; m++) {
      if (m > 0) term *= 16.0 / ((double)m * m);
      den += term;
    }
    ch->window[k] = num / den;
  }

  build_filter(ch);

  /* Start the ADC where the centred filter output begins */
  ch->position = 0.0;
  ch->filtered_end = -FILTER_DELAY;
  return ch;
}

void msl_channel_destroy(msl_channel_t *ch) {
  int pol, lane;
  if (!ch) return;
  free(ch->rec_coord);
  free(ch->rec_bits);
  free(ch->rec_info);
  free(ch->filter_re);
  free(ch->filter_im);
  free(ch->work_re);
  free(ch->work_im);
  for (pol = 0; pol < 2; pol++) {
    free(ch->hist_re[pol]);
    free(ch->hist_im[pol]);
  }
  for (lane = 0; lane < 4; lane++) free(ch->ring[lane]);
  free(ch);
}

int msl_channel_set(msl_channel_t *ch, const char *name, double value) {
  msl_channel_cfg_t *c = &ch->cfg;
  if (!strcmp(name, "format")) c->format = (int)value;
  else if (!strcmp(name, "next_format")) c->next_format = (int)value;
  else if (!strcmp(name, "start_symbol")) c->start_symbol = (int)value;
  else if (!strcmp(name, "frame_on")) c->frame_on = (int)value;
  else if (!strcmp(name, "cd_ps_nm")) {
    c->cd_ps_nm = value;
    build_filter(ch);
  } else if (!strcmp(name, "unshaped")) {
    c->unshaped = (int)value;
    build_filter(ch);
  } else if (!strcmp(name, "pol_theta")) c->pol_theta = value;
  else if (!strcmp(name, "pol_phase")) c->pol_phase = value;
  else if (!strcmp(name, "skew_xi")) c->skew[0] = value;
  else if (!strcmp(name, "skew_xq")) c->skew[1] = value;
  else if (!strcmp(name, "skew_yi")) c->skew[2] = value;
  else if (!strcmp(name, "skew_yq")) c->skew[3] = value;
  else if (!strcmp(name, "cfo_hz")) c->cfo_hz = value;
  else if (!strcmp(name, "linewidth_hz")) c->linewidth_hz = value;
  else if (!strcmp(name, "awgn_on")) c->awgn_on = (int)value;
  else if (!strcmp(name, "esn0_db")) c->esn0_db = value;
  else if (!strcmp(name, "esn0_step_block")) c->esn0_step_block = (long long)value;
  else if (!strcmp(name, "esn0_step_db")) c->esn0_step_db = value;
  else if (!strcmp(name, "clock_ppm")) c->clock_ppm = value;
  else if (!strcmp(name, "synth_ppm_per_lsb")) c->synth_ppm_per_lsb = value;
  else if (!strcmp(name, "synth_delay")) c->synth_delay = (int)value;
  else if (!strcmp(name, "synth_tau")) c->synth_tau = value;
  else if (!strcmp(name, "adc_gain")) c->adc_gain = value;
  else if (!strcmp(name, "cfo_rate_hz_per_s")) c->cfo_rate_hz_per_s = value;
  else if (!strcmp(name, "signal_on")) c->signal_on = (int)value;
  else if (!strcmp(name, "burst_block")) c->burst_block = (long long)value;
  else if (!strcmp(name, "burst_blocks")) c->burst_blocks = (int)value;
  else if (!strcmp(name, "burst_gain")) c->burst_gain = value;
  else if (!strcmp(name, "pilot_error_every")) c->pilot_error_every = (int)value;
  else if (!strcmp(name, "pilot_error_pols")) c->pilot_error_pols = (int)value;
  else if (!strcmp(name, "slip_at")) c->slip_at = (long long)value;
  else if (!strcmp(name, "slip_pols")) c->slip_pols = (int)value;
  else if (!strcmp(name, "x_carrier_phase")) c->x_carrier_phase = value;
  else if (!strcmp(name, "y_carrier_phase")) c->y_carrier_phase = value;
  else if (!strcmp(name, "y_carrier_hz")) c->y_carrier_hz = value;
  else if (!strcmp(name, "slip_turn")) {
    if (ch->slip_count >= MSL_CHANNEL_SLIPS) return -1;
    ch->slip_symbol[ch->slip_count] = c->slip_at;
    ch->slip_turn[ch->slip_count] = (int)value & 3;
    ch->slip_pols[ch->slip_count] = c->slip_pols;
    ch->slip_count++;
  }
  else return -1;
  return 0;
}

void msl_channel_set_label(msl_channel_t *ch, int format, int point, int label) {
  ch->cfg.label[format & 3][point & 63] = label;
}

/* Transmit one symbol per polarization and record it */
static void transmit_symbol(msl_channel_t *ch, double *sym_re, double *sym_im) {
  long long index = ch->next_symbol;
  int slot = (int)(index & RING_MASK);
  int sf_pos = (int)((ch->cfg.start_symbol + index) % MSL_SF_LEN);
  int format, pol, payload = 1;
  double scale;
  if (sf_pos == 0 && ch->cfg.next_format >= 0) {
    ch->cfg.format = ch->cfg.next_format;
    ch->cfg.next_format = -1;
  }
  int flip = 0;
  format = ch->cfg.format;
  scale = 1.0 / sqrt(mean_energy(format) * msl_channel_grid(format) * msl_channel_grid(format));
  if (ch->cfg.frame_on && (sf_pos < MSL_SYNC_LEN || (sf_pos % MSL_SUB_LEN) == 0)) payload = 0;

  /* Invert the in-phase sign of every n-th pilot, never of a sync symbol */
  if (!payload && sf_pos >= MSL_SYNC_LEN) {
    ch->pilots_sent++;
    if (ch->cfg.pilot_error_every > 0 && ch->pilots_sent % ch->cfg.pilot_error_every == 0)
      flip = ch->cfg.pilot_error_pols & 3;
  }

  for (pol = 0; pol < 2; pol++) {
    int ci, cq, bits = 0;
    if (payload) {
      int pi[64], pq[64], n = msl_channel_points(format, pi, pq), nb = bits_per_symbol(format);
      int b, k, point = 0;
      for (b = 0; b < nb; b++) bits |= prbs_bit(&ch->prbs[pol]) << b;
      for (k = 0; k < n; k++) {
        if (ch->cfg.label[format][k] == bits) {
          point = k;
          break;
        }
      }
      ci = pi[point] * msl_channel_grid(format);
      cq = pq[point] * msl_channel_grid(format);
    } else {
      int signs = (sf_pos < MSL_SYNC_LEN) ? msl_channel_sync_symbol(pol, sf_pos)
                                          : msl_channel_pilot_symbol(pol, sf_pos / MSL_SUB_LEN);
      int level = msl_channel_pilot_level(format) * msl_channel_grid(format);
      ci = (signs & 1) ? -level : level;
      cq = (signs & 2) ? -level : level;
      bits = signs;
      if ((flip >> pol) & 1) {
        ci = -ci;
        ch->pilot_errors[pol]++;
      }
    }
    ch->rec_coord[slot * 4 + pol * 2] = ci;
    ch->rec_coord[slot * 4 + pol * 2 + 1] = cq;
    ch->rec_bits[slot * 2 + pol] = bits;
    sym_re[pol] = ci * scale;
    sym_im[pol] = cq * scale;
  }
  ch->rec_info[slot] = payload | (format << MSL_INFO_FMT_LSB) | (sf_pos << MSL_INFO_SFPOS_LSB) |
                      ((flip & 1) << MSL_INFO_PILOT_ERR_X) | (((flip >> 1) & 1) << MSL_INFO_PILOT_ERR_Y);
  ch->next_symbol++;
}

/* Filter one chunk and apply rotation, carrier offset and phase noise */
static void produce_chunk(msl_channel_t *ch) {
  int pol, n, k;
  double sym_re[2], sym_im[2];
  double c = cos(ch->cfg.pol_theta), s = sin(ch->cfg.pol_theta);
  double fs = 2.0 * ch->cfg.symbol_rate;
  double cfo_step = 2.0 * M_PI * ch->cfg.cfo_hz / fs;
  double pn_sigma = sqrt(2.0 * M_PI * ch->cfg.linewidth_hz / fs);
  double y_step = 2.0 * M_PI * ch->cfg.y_carrier_hz / fs;
  static double out_re[2][FILTER_CHUNK], out_im[2][FILTER_CHUNK];

  /* Shift history and append upsampled symbols */
  for (pol = 0; pol < 2; pol++) {
    memmove(ch->hist_re[pol], ch->hist_re[pol] + FILTER_CHUNK,
            (FILTER_FFT - FILTER_CHUNK) * sizeof(double));
    memmove(ch->hist_im[pol], ch->hist_im[pol] + FILTER_CHUNK,
            (FILTER_FFT - FILTER_CHUNK) * sizeof(double));
  }
  for (n = 0; n < FILTER_CHUNK; n += 2) {
    transmit_symbol(ch, sym_re, sym_im);
    for (pol = 0; pol < 2; pol++) {
      int at = FILTER_FFT - FILTER_CHUNK + n;
      ch->hist_re[pol][at] = sym_re[pol];
      ch->hist_im[pol][at] = sym_im[pol];
      ch->hist_re[pol][at + 1] = 0.0;
      ch->hist_im[pol][at + 1] = 0.0;
    }
  }

  /* Overlap-save */
  for (pol = 0; pol < 2; pol++) {
    memcpy(ch->work_re, ch->hist_re[pol], FILTER_FFT * sizeof(double));
    memcpy(ch->work_im, ch->hist_im[pol], FILTER_FFT * sizeof(double));
    msl_fft_double(FILTER_FFT, ch->work_re, ch->work_im, -1);
    for (k = 0; k < FILTER_FFT; k++) {
      double a = ch->work_re[k], b = ch->work_im[k];
      ch->work_re[k] = a * ch->filter_re[k] - b * ch->filter_im[k];
      ch->work_im[k] = a * ch->filter_im[k] + b * ch->filter_re[k];
    }
    msl_fft_double(FILTER_FFT, ch->work_re, ch->work_im, +1);
    for (n = 0; n < FILTER_CHUNK; n++) {
      out_re[pol][n] = ch->work_re[FILTER_FFT - FILTER_CHUNK + n] / FILTER_FFT;
      out_im[pol][n] = ch->work_im[FILTER_FFT - FILTER_CHUNK + n] / FILTER_FFT;
    }
  }

  /* Step the phase of each polarization at its scheduled symbols, and turn Y against X */
  for (n = 0; n < FILTER_CHUNK; n++) {
    long long at = ch->filtered_end + n;
    for (k = 0; k < ch->slip_count; k++) {
      if (at == 2 * ch->slip_symbol[k]) {
        for (pol = 0; pol < 2; pol++)
          if ((ch->slip_pols[k] >> pol) & 1) ch->slip_phase[pol] += ch->slip_turn[k] * M_PI / 2.0;
        ch->slips_sent++;
      }
    }
    for (pol = 0; pol < 2; pol++) {
      double phase = ch->slip_phase[pol];
      double re = out_re[pol][n], im = out_im[pol][n];
      double sc, sn;
      if (pol == 0) phase += ch->cfg.x_carrier_phase;
      if (pol == 1) phase += ch->cfg.y_carrier_phase + ch->y_drift;
      sc = cos(phase);
      sn = sin(phase);
      out_re[pol][n] = re * sc - im * sn;
      out_im[pol][n] = re * sn + im * sc;
    }
    if (at >= 0) ch->y_drift = fmod(ch->y_drift + y_step, 2.0 * M_PI);
  }

  /* Rotate polarization, then mix with the receiver LO */
  for (n = 0; n < FILTER_CHUNK; n++) {
    long long at = ch->filtered_end + n;
    double ex = cos(ch->cfg.pol_phase), ey = sin(ch->cfg.pol_phase);
    double xr = c * out_re[0][n] - s * (ex * out_re[1][n] + ey * out_im[1][n]);
    double xi = c * out_im[0][n] - s * (ex * out_im[1][n] - ey * out_re[1][n]);
    double yr = s * (ex * out_re[0][n] - ey * out_im[0][n]) + c * out_re[1][n];
    double yi = s * (ex * out_im[0][n] + ey * out_re[0][n]) + c * out_im[1][n];
    double total = ch->lo_phase + ch->noise_phase;
    double lc = cos(total), ls = sin(total);
    int slot;
    if (at < 0) {
      xr = xi = yr = yi = 0.0;
    }
    slot = (int)(at & RING_MASK);
    ch->ring[MSL_LANE_XI][slot] = xr * lc - xi * ls;
    ch->ring[MSL_LANE_XQ][slot] = xr * ls + xi * lc;
    ch->ring[MSL_LANE_YI][slot] = yr * lc - yi * ls;
    ch->ring[MSL_LANE_YQ][slot] = yr * ls + yi * lc;
    if (at >= 0) {
      ch->lo_phase = fmod(ch->lo_phase + cfo_step, 2.0 * M_PI);
      if (pn_sigma > 0.0) ch->noise_phase += pn_sigma * rng_gauss(&ch->rng_phase);
    }
  }
  ch->filtered_end += FILTER_CHUNK;

  /* Drift the carrier offset once per chunk */
  ch->cfg.cfo_hz += ch->cfg.cfo_rate_hz_per_s * FILTER_CHUNK / fs;
}

static double window_at(const msl_channel_t *ch, double x) {
  double u = (x / (INTERP_HALF + 1) + 1.0) * 0.5 * WINDOW_POINTS;
  int i = (int)floor(u);
  double f = u - i;
  if (i < 0 || i >= WINDOW_POINTS) return 0.0;
  return ch->window[i] * (1.0 - f) + ch->window[i + 1] * f;
}

/* Band-limited read of one lane at a fractional position */
static double read_lane(const msl_channel_t *ch, int lane, double position) {
  double base = floor(position);
  double frac = position - base;
  long long i0 = (long long)base;
  double sum = 0.0, sine;
  int k;
  if (frac == 0.0) return ch->ring[lane][i0 & RING_MASK];
  sine = sin(M_PI * frac) / M_PI;
  for (k = -INTERP_HALF + 1; k <= INTERP_HALF; k++) {
    double x = frac - k;
    double tap = ((k & 1) ? -sine : sine) / x * window_at(ch, x);
    sum += tap * ch->ring[lane][(i0 + k) & RING_MASK];
  }
  return sum;
}

void msl_channel_step(msl_channel_t *ch, int freq_corr, msl_channel_out_t *out) {
  const msl_geom_t *g = &ch->geom;
  double sigma = 0.0, step_size, target, max_skew = 0.0, gain;
  long long first = ch->adc_index * g->p;
  int lane, n, k;

  /* Follow the synthesizer port */
  ch->synth_fifo[ch->synth_head] = (int)msl_wrap(freq_corr, MSL_W_FCORR);
  k = (ch->synth_head - ch->cfg.synth_delay + SYNTH_FIFO) % SYNTH_FIFO;
  ch->synth_head = (ch->synth_head + 1) % SYNTH_FIFO;
  target = ch->cfg.synth_ppm_per_lsb * ch->synth_fifo[k];
  if (ch->cfg.synth_tau > 0.0) ch->synth_ppm += (target - ch->synth_ppm) * (1.0 - exp(-1.0 / ch->cfg.synth_tau));
  else ch->synth_ppm = target;
  step_size = 1.0 / (1.0 + (ch->cfg.clock_ppm + ch->synth_ppm) * 1e-6);

  /* Make sure the field covers this block */
  for (lane = 0; lane < 4; lane++)
    if (fabs(ch->cfg.skew[lane]) > max_skew) max_skew = fabs(ch->cfg.skew[lane]);
  while ((double)ch->filtered_end < ch->position + g->s * 1.01 + max_skew + INTERP_HALF + 2)
    produce_chunk(ch);

  /* Move to the second noise level from the named ADC block on */
  if (ch->cfg.esn0_step_block >= 0 && ch->adc_index >= ch->cfg.esn0_step_block) {
    ch->cfg.esn0_db = ch->cfg.esn0_step_db;
    ch->cfg.esn0_step_block = -1;
  }
  if (ch->cfg.awgn_on) sigma = sqrt(0.5 / pow(10.0, ch->cfg.esn0_db / 10.0));

  /* Raise the gain for a saturation burst */
  gain = ch->cfg.adc_gain;
  if (ch->cfg.burst_blocks > 0 && ch->adc_index >= ch->cfg.burst_block &&
      ch->adc_index < ch->cfg.burst_block + ch->cfg.burst_blocks)
    gain *= ch->cfg.burst_gain;

  /* Sample, add noise and quantize */
  out->clip_count = 0;
  out->delay_samples = (double)ch->adc_index * g->s - ch->position;
  for (n = 0; n < g->s; n++) {
    for (lane = 0; lane < 4; lane++) {
      double value = 0.0;
      double code;
      if (ch->cfg.signal_on) value = read_lane(ch, lane, ch->position - ch->cfg.skew[lane]);
      if (sigma > 0.0) value += sigma * rng_gauss(&ch->rng_noise);
      code = floor(value * gain + 0.5);
      if (code > 127.0 || code < -128.0) out->clip_count++;
      if (code > 127.0) code = 127.0;
      if (code < -128.0) code = -128.0;
      out->adc[lane][n] = (int)code;
    }
    ch->position += step_size;
  }
  out->adc_valid = 1;

  /* Report the symbols of this block */
  for (k = 0; k < g->p; k++) {
    int slot = (int)((first + k) & RING_MASK);
    out->tx_x[2 * k] = ch->rec_coord[slot * 4];
    out->tx_x[2 * k + 1] = ch->rec_coord[slot * 4 + 1];
    out->tx_y[2 * k] = ch->rec_coord[slot * 4 + 2];
    out->tx_y[2 * k + 1] = ch->rec_coord[slot * 4 + 3];
    out->bits_x[k] = ch->rec_bits[slot * 2];
    out->bits_y[k] = ch->rec_bits[slot * 2 + 1];
    out->info[k] = ch->rec_info[slot];
  }
  out->tx_symbol = first;
  ch->adc_index++;
}

/* Dispersion compensation banks */
double msl_channel_cd_theta(int p, double cd_ps_nm, double wavelength_nm) {
  double fs = 2.0 * p * 480.0e6, lambda = wavelength_nm * 1e-9;
  return M_PI * lambda * lambda * cd_ps_nm * 1e-3 * fs * fs / SPEED_OF_LIGHT;
}

double msl_channel_cd_delay(int p, double delay, double cd_old_ps_nm, double cd_new_ps_nm,
                            double wavelength_nm, double cfo_hz) {
  double nu0 = cfo_hz / (2.0 * p * 480.0e6);
  double change = msl_channel_cd_theta(p, cd_new_ps_nm, wavelength_nm) -
                  msl_channel_cd_theta(p, cd_old_ps_nm, wavelength_nm);
  return delay + change * nu0 / M_PI;
}

void msl_channel_cd_bank(int p, double cd_ps_nm, double wavelength_nm, double delay, uint32_t *coef) {
  msl_channel_cd_bank_band(p, cd_ps_nm, wavelength_nm, delay, 2.5e9, coef);
}

void msl_channel_cd_bank_band(int p, double cd_ps_nm, double wavelength_nm, double delay, double margin_hz,
                              uint32_t *coef) {
  int n = 4 * p, k;
  double fs = 2.0 * p * 480.0e6;
  double f_pass = 1.1 * (p * 480.0e6) / 2.0 + margin_hz;
  double theta = msl_channel_cd_theta(p, cd_ps_nm, wavelength_nm);
  for (k = 0; k < n; k++) {
    double nu = (k < n / 2) ? (double)k / n : (double)k / n - 1.0;
    int re = 0, im = 0;
    if (margin_hz < 0.0 || fabs(nu * fs) <= f_pass) {
      double phase = theta * nu * nu - 2.0 * M_PI * nu * delay;
      re = (int)floor(16384.0 * cos(phase) + 0.5);
      im = (int)floor(16384.0 * sin(phase) + 0.5);
    }
    coef[k] = ((uint32_t)(im & 0xffff) << 16) | (uint32_t)(re & 0xffff);
  }
}

double msl_channel_get(const msl_channel_t *ch, const char *name, int *ok) {
  *ok = 1;
  if (!strcmp(name, "cfo_hz")) return ch->cfg.cfo_hz;
  if (!strcmp(name, "pilot_errors_x")) return (double)ch->pilot_errors[0];
  if (!strcmp(name, "pilot_errors_y")) return (double)ch->pilot_errors[1];
  if (!strcmp(name, "slips_sent")) return (double)ch->slips_sent;
  if (!strcmp(name, "tx_symbol")) return (double)ch->next_symbol;
  if (!strcmp(name, "adc_block")) return (double)ch->adc_index;
  *ok = 0;
  return 0.0;
}

int msl_channel_block(const msl_channel_t *ch) { return ch->geom.p; }

const msl_channel_cfg_t *msl_channel_config(const msl_channel_t *ch) { return &ch->cfg; }
