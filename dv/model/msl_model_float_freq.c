/* Frequency offset, floating-point twin */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#define FRQF_TURN (2.0 * 3.14159265358979323846)
#define FRQF_PULL_UPDATES 8
#define FRQF_WORD_UNIT (1.0 / 16777216.0)
#define FRQF_RINGS 3
#define FRQF_LEVEL_BLOCKS 16
#define FRQF_GROUP 16
#define FRQF_LAG_B 4
#define FRQF_BASE_MAX 32

/* Coarse ring windows per format in 1/32 of the measured symbol power (a zero edge is no bound,
   a negative one an unused ring), with the weight of each kept ring */
static const struct {
  double low;
  double high;
  double weight;
} frqf_rings[4][FRQF_RINGS] = {
    {{0, 0, 1}, {-1, 0, 0}, {-1, 0, 0}},
    {{0, 13, 64}, {44, 0, 1}, {-1, 0, 0}},
    {{0, 6, 128}, {26, 32, 4}, {-1, 0, 0}},
    {{0, 3, 64}, {12, 15, 4}, {69, 0, 0.5}},
};

struct msl_freq_float {
  msl_geom_t geom;
  double theta;
  double word;
  double integral;
  double drift;
  int window_log;
  int track_updates;
  int format;
  double acc_re;
  double acc_im;
  double level;
  double level_acc;
  int level_count;
  int count;
  int stage;
  int mode_prev;
  double last_pilot[2][2];
  int last_ok;
};

msl_freq_float_t *msl_freq_float_create(int p) {
  msl_freq_float_t *model = (msl_freq_float_t *)calloc(1, sizeof(*model));
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  return model;
}

void msl_freq_float_destroy(msl_freq_float_t *model) { free(model); }

/* Select the format of the ring windows and of the hold clip, QPSK until called */
void msl_freq_float_format(msl_freq_float_t *model, int format) { model->format = format; }

/* Weight of a symbol in the coarse estimate, zero outside every ring window of the format */
static double frqf_weight(double u, double v, int format, double level) {
  double r2 = u * u + v * v;
  int ring;
  for (ring = 0; ring < FRQF_RINGS; ring++) {
    double low = frqf_rings[format & 3][ring].low, high = frqf_rings[format & 3][ring].high;
    if (low < 0) continue;
    if (r2 >= low * level / 32.0 && (high == 0 || r2 < high * level / 32.0))
      return frqf_rings[format & 3][ring].weight;
  }
  return 0.0;
}

/* Fourth power of the later symbol times the conjugate fourth power of the earlier one */
static void frqf_pair(double u1, double v1, double u0, double v0, int format, double level,
                      double *re, double *im) {
  double a1 = u1 * u1 - v1 * v1, b1 = 2 * u1 * v1;
  double a0 = u0 * u0 - v0 * v0, b0 = 2 * u0 * v0;
  double w = frqf_weight(u1, v1, format, level) * frqf_weight(u0, v0, format, level);
  double q1r = a1 * a1 - b1 * b1, q1i = 2 * a1 * b1;
  double q0r = a0 * a0 - b0 * b0, q0i = 2 * a0 * b0;
  *re += w * (q1r * q0r + q1i * q0i);
  *im += w * (q1i * q0r - q1r * q0i);
}

/* One block: derotate with the current word, then update the estimate of the mode.
   Words are in turns per symbol. Gains as the fixed unit: 2^kc blocks per update, 2^-kp for the
   first updates of TRACK and 2^-ki after them, with the drift integrated at 2^-(2 ki + 2). */
void msl_freq_float_block(msl_freq_float_t *model, int mode, int kc, int kp, int ki, int valid,
                          int aligned, const double *x, const double *y, double *x_out,
                          double *y_out, double *word) {
  int p = model->geom.p;
  int subs = model->geom.sub_blocks;
  double sum_re = 0, sum_im = 0;
  int base = p / 2 < FRQF_BASE_MAX ? p / 2 : FRQF_BASE_MAX;
  int lane, pol, j, contribute = 0;

  /* Clear the words on entry into COARSE, so stage A measures the absolute offset */
  if (mode == MSL_FRQ_MODE_COARSE && model->mode_prev != MSL_FRQ_MODE_COARSE) {
    model->word = 0.0;
    model->integral = 0.0;
    model->drift = 0.0;
  }
  model->mode_prev = mode;

  for (lane = 0; lane < p; lane++) {
    double phase = model->theta + lane * model->word;
    double c = cos(FRQF_TURN * phase), s = sin(FRQF_TURN * phase);
    for (pol = 0; pol < 2; pol++) {
      const double *bus = pol ? y : x;
      double *dst = pol ? y_out : x_out;
      double u = bus[2 * lane], v = bus[2 * lane + 1];
      dst[2 * lane] = u * c + v * s;
      dst[2 * lane + 1] = v * c - u * s;
    }
  }
  model->theta = fmod(model->theta + p * model->word, 1.0);

  /* Mean symbol power of the coarse lanes over the last 16 valid blocks */
  if (valid) {
    for (pol = 0; pol < 2; pol++) {
      const double *bus = pol ? y : x;
      for (lane = 0; lane < 16; lane++)
        model->level_acc += bus[2 * lane] * bus[2 * lane] + bus[2 * lane + 1] * bus[2 * lane + 1];
    }
    if (++model->level_count == FRQF_LEVEL_BLOCKS) {
      model->level = model->level_acc / (32.0 * FRQF_LEVEL_BLOCKS);
      model->level_acc = 0;
      model->level_count = 0;
    }
  }

  /* Coarse pairs of the stage on the derotated block: lag 1, then 4 within the lane groups at 0
     and G, then G between the groups */
  if (mode == MSL_FRQ_MODE_COARSE) {
    for (pol = 0; pol < 2; pol++) {
      const double *bus = pol ? y_out : x_out;
      int group, k, lag = model->stage == 0 ? 1 : FRQF_LAG_B;
      if (model->stage == 2) {
        for (k = 0; k < FRQF_GROUP; k++)
          frqf_pair(bus[2 * (base + k)], bus[2 * (base + k) + 1], bus[2 * k], bus[2 * k + 1],
                    model->format, model->level, &sum_re, &sum_im);
        continue;
      }
      for (group = 0; group < 2; group++)
        for (k = group * base + lag; k < group * base + FRQF_GROUP; k++)
          frqf_pair(bus[2 * k], bus[2 * k + 1], bus[2 * (k - lag)], bus[2 * (k - lag) + 1],
                    model->format, model->level, &sum_re, &sum_im);
    }
    contribute = valid;
  } else if (mode == MSL_FRQ_MODE_TRACK) {
    for (pol = 0; pol < 2; pol++) {
      const double *bus = pol ? y_out : x_out;
      if (subs == 1 && model->last_ok)
        frqf_pair(bus[0], bus[1], model->last_pilot[pol][0], model->last_pilot[pol][1],
                  MSL_FMT_QPSK, 0.0, &sum_re, &sum_im);
      for (j = 1; j < subs; j++)
        frqf_pair(bus[64 * j], bus[64 * j + 1], bus[64 * (j - 1)], bus[64 * (j - 1) + 1],
                  MSL_FMT_QPSK, 0.0, &sum_re, &sum_im);
    }
    contribute = valid && aligned;
  }
  for (pol = 0; pol < 2; pol++) {
    const double *bus = pol ? y_out : x_out;
    model->last_pilot[pol][0] = bus[2 * MSL_SUB_LEN * (subs - 1)];
    model->last_pilot[pol][1] = bus[2 * MSL_SUB_LEN * (subs - 1) + 1];
  }
  model->last_ok = valid && aligned;

  /* Keep the drift per update when the window length changes */
  if ((kc < 10 ? kc : 10) != model->window_log) {
    model->drift = ldexp(model->drift, (kc < 10 ? kc : 10) - model->window_log);
    model->window_log = kc < 10 ? kc : 10;
  }

  if (mode != MSL_FRQ_MODE_TRACK) model->track_updates = 0;
  if (mode != MSL_FRQ_MODE_COARSE) model->stage = 0;
  if (mode != MSL_FRQ_MODE_COARSE && mode != MSL_FRQ_MODE_TRACK) {
    model->acc_re = 0;
    model->acc_im = 0;
    model->count = 0;
  } else if (contribute) {
    model->acc_re += sum_re;
    model->acc_im += sum_im;
    if (++model->count >= (1 << (kc < 10 ? kc : 10)) && model->acc_re == 0.0 &&
        model->acc_im == 0.0) {
      /* Drop a window without signal */
      model->count = 0;
    } else if (model->count >= (1 << (kc < 10 ? kc : 10))) {
      double angle = atan2(model->acc_im, model->acc_re) / FRQF_TURN;
      if (mode == MSL_FRQ_MODE_COARSE) {
        int lag = model->stage == 0 ? 1 : model->stage == 1 ? FRQF_LAG_B : base;
        model->word = fmin(fmax(model->word + angle / (4.0 * lag), -0.125), 0.125);
        model->integral = model->word;
        if (model->stage < 2) model->stage++;
        model->drift = 0.0;
      } else {
        double residual = angle / 128.0;
        int pulling = model->track_updates < FRQF_PULL_UPDATES;
        int shift = pulling ? kp : ki;
        if (!pulling) {
          double bound = ldexp(FRQF_WORD_UNIT, 15 - model->format);
          residual = fmin(fmax(residual, -bound), bound);
        }

        /* Add the drift of the previous update, then integrate the new residual into it */
        model->integral += ldexp(residual, -shift) + model->drift;
        if (!pulling) model->drift += ldexp(residual, -(2 * ki + 2));
        model->word = model->integral;
        if (model->track_updates < FRQF_PULL_UPDATES) model->track_updates++;
      }
      model->acc_re = 0;
      model->acc_im = 0;
      model->count = 0;
    }
  }
  if (word) *word = model->word;
}
