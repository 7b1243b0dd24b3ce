/* Fixed-point carrier recovery against its floating-point twin */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define ACC_LINEWIDTH_HZ 200e3
#define ACC_WINDOW_CODE 2
#define ACC_TARGET_BER 1e-2
#define ACC_MAX_PENALTY_DB 0.3
#define ACC_POINTS 9

static const int acc_grid[4] = {MSL_GRID_QPSK, MSL_GRID_QAM16, MSL_GRID_QAM32, MSL_GRID_QAM64};
static const int acc_bits[4] = {2, 4, 5, 6};
static const int acc_max[4] = {1, 3, 5, 7};
static const double acc_start_db[4] = {5.0, 12.0, 17.0, 18.0};

typedef struct {
  uint64_t state;
  int spare_valid;
  double spare;
} acc_rng_t;

static double acc_uniform(acc_rng_t *rng) {
  rng->state = rng->state * 6364136223846793005ULL + 1442695040888963407ULL;
  return ((rng->state >> 11) + 0.5) / 9007199254740992.0;
}

static double acc_gauss(acc_rng_t *rng) {
  double u1, u2;
  if (rng->spare_valid) {
    rng->spare_valid = 0;
    return rng->spare;
  }
  u1 = acc_uniform(rng);
  u2 = acc_uniform(rng);
  rng->spare = sqrt(-2 * log(u1)) * sin(2 * M_PI * u2);
  rng->spare_valid = 1;
  return sqrt(-2 * log(u1)) * cos(2 * M_PI * u2);
}

static int gray(int value) { return value ^ (value >> 1); }

/* Bit label of a point: Gray per axis for square formats, the point index for 32QAM */
static int acc_label(int fmt, int index) {
  int side = fmt == MSL_FMT_QPSK ? 2 : fmt == MSL_FMT_QAM16 ? 4 : 8;
  int half = acc_bits[fmt] / 2;
  if (fmt == MSL_FMT_QAM32) return index;
  return gray(index % side) | (gray(index / side) << half);
}

/* Nearest point on the grid, the decision rule of the carrier recovery */
static int acc_decide(int fmt, double re, double im) {
  int g = acc_grid[fmt], m = acc_max[fmt];
  int n_re = 2 * (int)floor(re / (2.0 * g)) + 1, n_im = 2 * (int)floor(im / (2.0 * g)) + 1;
  int k, points = msl_constellation_size(fmt);
  if (n_re > m) n_re = m;
  if (n_re < -m) n_re = -m;
  if (n_im > m) n_im = m;
  if (n_im < -m) n_im = -m;
  if (fmt == MSL_FMT_QAM32 && abs(n_re) == 5 && abs(n_im) == 5) {
    if (fabs(re) >= fabs(im))
      n_im = n_im > 0 ? 3 : -3;
    else
      n_re = n_re > 0 ? 3 : -3;
  }
  for (k = 0; k < points; k++) {
    int u, v;
    msl_constellation_point(fmt, k, &u, &v);
    if (u == n_re && v == n_im) return k;
  }
  return 0;
}

/* Bit errors of one sub-block with the quadrant that fits it best */
static long long acc_subblock_errors(int fmt, const double *re, const double *im,
                                     const int *sent) {
  long long best = -1;
  int q, k;
  for (q = 0; q < 4; q++) {
    long long errors = 0;
    for (k = 0; k < MSL_SUB_LEN; k++) {
      double r = re[k], i = im[k], t;
      int turn;
      for (turn = 0; turn < q; turn++) {
        t = r;
        r = -i;
        i = t;
      }
      errors += __builtin_popcount(acc_label(fmt, acc_decide(fmt, r, i)) ^ acc_label(fmt, sent[k]));
    }
    if (best < 0 || errors < best) best = errors;
  }
  return best;
}

/* Bit error ratio of the fixed model and the twin at one Es/N0 */
static void acc_run(int p, int fmt, double esn0_db, long long symbols, double *ber_fixed,
                    double *ber_float) {
  msl_cpr_model_t *fixed = msl_cpr_create(p);
  msl_cpr_float_t *twin = msl_cpr_float_create(p);
  msl_cpr_in_t in;
  msl_cpr_out_t out;
  acc_rng_t rng = {(uint64_t)(1000 * esn0_db) + 77 * (uint64_t)fmt + (uint64_t)p, 0, 0};
  double es = 0, sigma, phase[2] = {0.3, -1.1};
  double step_sigma = sqrt(2 * M_PI * ACC_LINEWIDTH_HZ / (p * 480e6));
  double fx[2 * MSL_P_MAX], fy[2 * MSL_P_MAX], ox[2 * MSL_P_MAX], oy[2 * MSL_P_MAX];
  int sent_queue[128][2][MSL_P_MAX];
  long long blocks = symbols / p, b;
  long long errors_fixed = 0, errors_float = 0, bits_fixed = 0, bits_float = 0;
  int latency = msl_cpr_latency(p);
  int ahead = twin ? msl_cpr_float_delay(twin) : 0;
  int points = msl_constellation_size(fmt);
  int k, lane, pol;

  for (k = 0; k < points; k++) {
    int u, v;
    msl_constellation_point(fmt, k, &u, &v);
    es += (double)acc_grid[fmt] * acc_grid[fmt] * (u * u + v * v) / points;
  }
  sigma = sqrt(es / pow(10.0, esn0_db / 10.0) / 2.0);

  memset(&in, 0, sizeof(in));
  msl_cpr_step(fixed, &in, &out);
  in.rst_n = 1;
  msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_FMT_LSB, 2, (uint32_t)fmt);
  msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_CPR_A_LSB, MSL_W_CPR_A, ACC_WINDOW_CODE);

  for (b = 0; b < blocks + latency + 1; b++) {
    int *sent = &sent_queue[b % 128][0][0];
    in.frq_tag = (1 << MSL_TAG_VALID) | (b == 0 ? 1 << MSL_TAG_COMMIT : 0);
    for (lane = 0; lane < p; lane++) {
      for (pol = 0; pol < 2; pol++) {
        int u, v, index = (int)(acc_uniform(&rng) * points);
        double sr, si, re, im, c, s;
        int *bus = pol ? in.frq_y : in.frq_x;
        double *fbus = pol ? fy : fx;
        if (index >= points) index = points - 1;
        msl_constellation_point(fmt, index, &u, &v);
        sent_queue[b % 128][pol][lane] = index;
        phase[pol] += step_sigma * acc_gauss(&rng);
        c = cos(phase[pol]);
        s = sin(phase[pol]);
        sr = acc_grid[fmt] * u;
        si = acc_grid[fmt] * v;
        re = sr * c - si * s + sigma * acc_gauss(&rng);
        im = sr * s + si * c + sigma * acc_gauss(&rng);
        fbus[2 * lane] = re;
        fbus[2 * lane + 1] = im;
        bus[2 * lane] = (int)msl_sat((int64_t)floor(re + 0.5), 10);
        bus[2 * lane + 1] = (int)msl_sat((int64_t)floor(im + 0.5), 10);
      }
    }
    (void)sent;
    msl_cpr_step(fixed, &in, &out);

    /* Fixed model output of block b - latency */
    if (b >= latency && b - latency < blocks && (out.cpr_tag & 1)) {
      long long src = b - latency;
      for (pol = 0; pol < 2; pol++) {
        const int *bus = pol ? out.cpr_y : out.cpr_x;
        for (k = 0; k < p; k += MSL_SUB_LEN) {
          double re[MSL_SUB_LEN], im[MSL_SUB_LEN];
          int j;
          for (j = 0; j < MSL_SUB_LEN; j++) {
            re[j] = bus[2 * (k + j)];
            im[j] = bus[2 * (k + j) + 1];
          }
          errors_fixed += acc_subblock_errors(fmt, re, im, &sent_queue[src % 128][pol][k]);
          bits_fixed += (long long)MSL_SUB_LEN * acc_bits[fmt];
        }
      }
    }

    /* Twin output of block b - ahead */
    if (b < blocks + ahead && msl_cpr_float_block(twin, fmt, ACC_WINDOW_CODE + 1, 1, 0, fx, fy, ox, oy, NULL)) {
      long long src = b - ahead;
      if (src < blocks) {
        for (pol = 0; pol < 2; pol++) {
          const double *bus = pol ? oy : ox;
          for (k = 0; k < p; k += MSL_SUB_LEN) {
            double re[MSL_SUB_LEN], im[MSL_SUB_LEN];
            int j;
            for (j = 0; j < MSL_SUB_LEN; j++) {
              re[j] = bus[2 * (k + j)];
              im[j] = bus[2 * (k + j) + 1];
            }
            errors_float += acc_subblock_errors(fmt, re, im, &sent_queue[src % 128][pol][k]);
            bits_float += (long long)MSL_SUB_LEN * acc_bits[fmt];
          }
        }
      }
    }
  }
  *ber_fixed = bits_fixed ? (double)errors_fixed / bits_fixed : 1.0;
  *ber_float = bits_float ? (double)errors_float / bits_float : 1.0;
  msl_cpr_destroy(fixed);
  msl_cpr_float_destroy(twin);
}

/* Es/N0 where a falling BER curve crosses the target, log-linear between points */
static double acc_crossing(const double *snr, const double *ber, int count) {
  int k;
  for (k = 1; k < count; k++) {
    if (ber[k - 1] >= ACC_TARGET_BER && ber[k] < ACC_TARGET_BER && ber[k] > 0) {
      double t = (log10(ber[k - 1]) - log10(ACC_TARGET_BER)) / (log10(ber[k - 1]) - log10(ber[k]));
      return snr[k - 1] + t * (snr[k] - snr[k - 1]);
    }
  }
  return NAN;
}

#ifdef __cplusplus
extern "C" {
#endif

/* Returns the number of formats whose penalty is over the limit or not measured */
int msl_cpr_accuracy_test(int p, long long symbols) {
  int formats = p == 64 ? 3 : 4;
  int fmt, k, failures = 0;
  printf("carrier recovery accuracy, P = %d, A = %d, %g Hz linewidth, %lld symbols per point\n", p,
         32 * (ACC_WINDOW_CODE + 1), ACC_LINEWIDTH_HZ, symbols);
  for (fmt = 0; fmt < formats; fmt++) {
    double snr[ACC_POINTS], ber_fixed[ACC_POINTS], ber_float[ACC_POINTS];
    double at_fixed, at_float;
    for (k = 0; k < ACC_POINTS; k++) {
      snr[k] = acc_start_db[fmt] + 0.5 * k;
      acc_run(p, fmt, snr[k], symbols, &ber_fixed[k], &ber_float[k]);
      printf("  format %d Es/N0 %.1f dB: BER fixed %.3e, float %.3e\n", fmt, snr[k], ber_fixed[k],
             ber_float[k]);
    }
    at_fixed = acc_crossing(snr, ber_fixed, ACC_POINTS);
    at_float = acc_crossing(snr, ber_float, ACC_POINTS);
    printf("  format %d: BER 1e-2 at %.2f dB fixed, %.2f dB float, penalty %.2f dB\n", fmt,
           at_fixed, at_float, at_fixed - at_float);
    if (isnan(at_fixed) || isnan(at_float) || at_fixed - at_float > ACC_MAX_PENALTY_DB) failures++;
  }
  return failures;
}

#ifdef __cplusplus
}
#endif
