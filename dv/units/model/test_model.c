/* Reference model self-test */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#include "msl_channel.h"
#include "msl_model.h"

static int failures;

static void check(int ok, const char *what) {
  printf("%s %s\n", ok ? "pass" : "FAIL", what);
  if (!ok) failures++;
}

static uint64_t seed_state = 1001;

static int random_int(int low, int high) {
  seed_state = seed_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return low + (int)((seed_state >> 33) % (uint64_t)(high - low + 1));
}

/* Compare the fixed-point transforms with a direct DFT */
static void test_fft(int p) {
  msl_cdc_model_t *m = msl_cdc_create(p);
  int n = 4 * p, trial, k;
  int x[2 * MSL_NFFT_MAX], spec[2 * MSL_NFFT_MAX], y[2 * MSL_NFFT_MAX];
  double in_re[MSL_NFFT_MAX], in_im[MSL_NFFT_MAX], ref_re[MSL_NFFT_MAX], ref_im[MSL_NFFT_MAX];
  double worst_fwd = 0.0, worst_inv = 0.0, power_inv = 0.0;
  char text[120];

  for (trial = 0; trial < 20; trial++) {
    int amplitude = (trial == 0) ? 512 : random_int(8, 512);

    /* Forward on random 10-bit samples, full scale in the first trial */
    for (k = 0; k < n; k++) {
      x[2 * k] = (trial == 0) ? -512 : random_int(-amplitude, amplitude - 1);
      x[2 * k + 1] = (trial == 0) ? -512 : random_int(-amplitude, amplitude - 1);
      in_re[k] = 32.0 * x[2 * k] / n;
      in_im[k] = 32.0 * x[2 * k + 1] / n;
    }
    msl_cdc_fft_forward(m, x, spec);
    if (trial == 0) check(spec[0] == -16384 && spec[1] == -16384, "full-scale constant gives X[0] = -16384 - 16384j");
    msl_dft_direct(n, in_re, in_im, ref_re, ref_im, -1);
    for (k = 0; k < n; k++) {
      double e = fmax(fabs(spec[2 * k] - ref_re[k]), fabs(spec[2 * k + 1] - ref_im[k]));
      if (e > worst_fwd) worst_fwd = e;
    }

    /* Inverse on random spectra that stay below saturation */
    for (k = 0; k < n; k++) {
      int limit = (int)(amplitude * 8.0 / sqrt((double)n)) + 1;
      spec[2 * k] = random_int(-limit, limit);
      spec[2 * k + 1] = random_int(-limit, limit);
      in_re[k] = spec[2 * k];
      in_im[k] = spec[2 * k + 1];
    }
    msl_cdc_fft_inverse(m, spec, y);
    msl_dft_direct(n, in_re, in_im, ref_re, ref_im, +1);
    for (k = 0; k < n; k++) {
      double e = fmax(fabs(y[2 * k] - ref_re[k]), fabs(y[2 * k + 1] - ref_im[k]));
      if (e > worst_inv) worst_inv = e;
      power_inv += e * e / (20.0 * n);
    }
  }

  /* Rounding bound: half an LSB per stage, halved by every later scaled stage, plus twiddles */
  snprintf(text, sizeof(text), "P=%d forward FFT within 2.5 LSB of direct DFT (worst %.3f)", p, worst_fwd);
  check(worst_fwd <= 2.5, text);
  /* Unscaled inverse stages let random product rounding grow with the square root of N */
  snprintf(text, sizeof(text), "P=%d inverse FFT within sqrt(N) of direct DFT (worst %.3f)", p, worst_inv);
  check(worst_inv <= sqrt((double)n), text);
  snprintf(text, sizeof(text), "P=%d inverse FFT rms error below 0.2 sqrt(N) (%.3f)", p, sqrt(power_inv));
  check(sqrt(power_inv) < 0.2 * sqrt((double)n), text);
  msl_cdc_destroy(m);
}

/* Frame sequences against the packed words of the frame specification */
static void test_frame(void) {
  static const char *sync_hex[2] = {"b33e44570f34144fcf151433cfbaea59",
                                    "3213b83a5fa72a74674f74eb4e9b1624"};
  static const char *pilot_hex[2] = {
      "c7caf5194c23107bc0a5018c021007c00affe6aa8999e22287860a08181fdfd5"
      "2acc66ef7694b631b7bdb5adb26db8925e38d7a13583b205b80da0127fc7550d",
      "1b6fdb6adb66db76db4924e38e85e9f29d462cf7914a3ce7ae8a69e7628b79e4"
      "a28e79e8a29e79d75d34d3b13a43a7058bf21ab8265f88d5e13283b9fa5d58d0"};
  int pol, bit, ok_sync = 1, ok_pilot = 1;
  for (pol = 0; pol < 2; pol++) {
    for (bit = 0; bit < 128; bit++) {
      char digit = sync_hex[pol][31 - bit / 4];
      int value = (digit <= '9') ? digit - '0' : digit - 'a' + 10;
      int expect = (value >> (bit % 4)) & 1;
      int got = (msl_channel_sync_symbol(pol, bit / 2) >> (bit % 2)) & 1;
      if (got != expect) ok_sync = 0;
    }
    for (bit = 0; bit < 512; bit++) {
      char digit = pilot_hex[pol][127 - bit / 4];
      int value = (digit <= '9') ? digit - '0' : digit - 'a' + 10;
      int expect = (value >> (bit % 4)) & 1;
      int got = (msl_channel_pilot_symbol(pol, bit / 2) >> (bit % 2)) & 1;
      if (got != expect) ok_pilot = 0;
    }
  }
  check(ok_sync, "sync words match the packed X and Y words");
  check(ok_pilot, "pilots match the packed X and Y words");
}

/* Root-raised-cosine matched filter at two samples per symbol, sum of squares 1 */
#define MF_HALF 200
static double mf_taps[2 * MF_HALF + 1];

static void build_matched_filter_at(double shift) {
  static double re[4096], im[4096];
  int k;
  double beta = 0.1, power = 0.0;
  for (k = 0; k < 4096; k++) {
    double f = (k < 2048) ? k / 4096.0 : k / 4096.0 - 1.0, af = fabs(f), shape;
    if (af <= (1.0 - beta) / 4.0) shape = 2.0;
    else if (af <= (1.0 + beta) / 4.0) shape = 1.0 + cos(M_PI * 2.0 / beta * (af - (1.0 - beta) / 4.0));
    else shape = 0.0;
    re[k] = sqrt(shape) * cos(2.0 * M_PI * f * shift);
    im[k] = sqrt(shape) * sin(2.0 * M_PI * f * shift);
  }
  msl_fft_double(4096, re, im, +1);
  for (k = -MF_HALF; k <= MF_HALF; k++) {
    mf_taps[k + MF_HALF] = re[(k + 4096) % 4096] / 4096.0;
    power += mf_taps[k + MF_HALF] * mf_taps[k + MF_HALF];
  }
  for (k = 0; k <= 2 * MF_HALF; k++) mf_taps[k] /= sqrt(power);
}

/* Taps h(m + shift), so a signal late by shift samples is sampled on its symbol centres */
static void build_matched_filter(void) { build_matched_filter_at(0.0); }

typedef struct {
  double esn0_db;
  double cd_ps_nm;
  double cfo_hz;
  int use_cdc;
  int blocks;
  double skew;
  double clock_ppm;
  double linewidth_hz;
  int format;
} channel_case_t;

static double phase_lag_power;

/* Run the channel, optionally through the cdc model, and measure the symbol SNR */
static double run_channel(int p, const channel_case_t *cc, int *errors) {
  msl_channel_cfg_t cfg;
  msl_channel_t *ch;
  msl_cdc_model_t *cdc = NULL;
  msl_channel_out_t *out = (msl_channel_out_t *)calloc(1, sizeof(msl_channel_out_t));
  msl_cdc_in_t *cin = (msl_cdc_in_t *)calloc(1, sizeof(msl_cdc_in_t));
  msl_cdc_out_t *cout = (msl_cdc_out_t *)calloc(1, sizeof(msl_cdc_out_t));
  int s = 2 * p, blocks = cc->blocks, b, n, k, pol, lag = 0;
  int total = blocks * s;
  double *rx[2][2], *tx[2][2];
  double sig = 0.0, err = 0.0, gain, scale, fs = 2.0 * p * 480.0e6, settled = 0.0, shift;
  double *phase = (double *)calloc((size_t)total, sizeof(double));
  int lag_symbols = 50, first = 600, count = 0, offset, points, grid;
  int point_i[64], point_q[64], *bits, *payload;
  double energy = 0.0;
  uint32_t bank[MSL_NFFT_MAX];

  msl_channel_defaults(&cfg, p);
  cfg.seed = 1001;
  cfg.awgn_on = cc->esn0_db < 90.0;
  cfg.esn0_db = cc->esn0_db;
  cfg.cd_ps_nm = cc->cd_ps_nm;
  cfg.cfo_hz = cc->cfo_hz;
  cfg.linewidth_hz = cc->linewidth_hz;
  cfg.format = cc->format;
  cfg.clock_ppm = cc->clock_ppm;
  for (k = 0; k < 4; k++) cfg.skew[k] = cc->skew;
  ch = msl_channel_create(&cfg);
  gain = cfg.adc_gain;
  grid = msl_channel_grid(cc->format);
  points = msl_channel_points(cc->format, point_i, point_q);
  for (k = 0; k < points; k++) energy += (double)(point_i[k] * point_i[k] + point_q[k] * point_q[k]) / points;
  scale = 1.0 / (sqrt(energy) * grid);
  bits = (int *)calloc((size_t)total, sizeof(int));
  payload = (int *)calloc((size_t)total / 2, sizeof(int));
  for (pol = 0; pol < 2; pol++)
    for (k = 0; k < 2; k++) {
      rx[pol][k] = (double *)calloc((size_t)total, sizeof(double));
      tx[pol][k] = (double *)calloc((size_t)total / 2, sizeof(double));
    }

  if (cc->use_cdc) {
    cdc = msl_cdc_create(p);
    msl_channel_cd_bank(p, cc->cd_ps_nm, 1550.0, s / 2.0, bank);
    cin->rst_n = 1;
    cin->tim_tag = 1 << MSL_TAG_VALID;
    for (k = 0; k < 4 * p; k++) {
      cin->reg_cd_wr_en = 1;
      cin->reg_cd_wr_bank = 0;
      cin->reg_cd_wr_addr = k;
      cin->reg_cd_wr_data = bank[k];
      msl_cdc_step(cdc, cin, cout);
    }
    cin->reg_cd_wr_en = 0;

    /* The cdc output is late by its latency in blocks and by the bank delay of S/2 samples */
    lag = msl_cdc_latency(cdc) * s + s / 2;
  }

  for (b = 0; b < blocks; b++) {
    /* Cancel the clock offset through the synthesizer port after 16 blocks */
    int correction = (b >= 16) ? (int)floor(-cc->clock_ppm / cfg.synth_ppm_per_lsb + 0.5) : 0;
    msl_channel_step(ch, correction, out);
    settled = out->delay_samples;
    for (k = 0; k < p; k++) {
      tx[0][0][b * p + k] = out->tx_x[2 * k] * scale;
      tx[0][1][b * p + k] = out->tx_x[2 * k + 1] * scale;
      tx[1][0][b * p + k] = out->tx_y[2 * k] * scale;
      tx[1][1][b * p + k] = out->tx_y[2 * k + 1] * scale;
      bits[2 * (b * p + k)] = out->bits_x[k];
      bits[2 * (b * p + k) + 1] = out->bits_y[k];
      payload[b * p + k] = out->info[k] & 1;
    }
    if (cdc) {
      /* Feed ADC codes as 10-bit samples at twice the code */
      for (n = 0; n < s; n++) {
        cin->tim_x[2 * n] = 2 * out->adc[MSL_LANE_XI][n];
        cin->tim_x[2 * n + 1] = 2 * out->adc[MSL_LANE_XQ][n];
        cin->tim_y[2 * n] = 2 * out->adc[MSL_LANE_YI][n];
        cin->tim_y[2 * n + 1] = 2 * out->adc[MSL_LANE_YQ][n];
      }
      msl_cdc_step(cdc, cin, cout);
      for (n = 0; n < s; n++) {
        rx[0][0][b * s + n] = cout->cdc_x[2 * n] / (2.0 * gain);
        rx[0][1][b * s + n] = cout->cdc_x[2 * n + 1] / (2.0 * gain);
        rx[1][0][b * s + n] = cout->cdc_y[2 * n] / (2.0 * gain);
        rx[1][1][b * s + n] = cout->cdc_y[2 * n + 1] / (2.0 * gain);
      }
    } else {
      for (n = 0; n < s; n++) {
        rx[0][0][b * s + n] = out->adc[MSL_LANE_XI][n] / gain;
        rx[0][1][b * s + n] = out->adc[MSL_LANE_XQ][n] / gain;
        rx[1][0][b * s + n] = out->adc[MSL_LANE_YI][n] / gain;
        rx[1][1][b * s + n] = out->adc[MSL_LANE_YQ][n] / gain;
      }
    }
  }

  /* Matched filter, symbol k at sample 2k plus the lag and the skew or clock delay */
  shift = cc->skew + settled;
  offset = (int)floor(shift);
  build_matched_filter_at(shift - offset);
  if (cc->clock_ppm != 0.0) first = total / 4;
  *errors = 0;
  for (k = first; 2 * k + lag + offset + MF_HALF < total && k < total / 2 - 300; k++) {
    int centre = 2 * k + lag + offset;
    for (pol = 0; pol < 2; pol++) {
      double zr = 0.0, zi = 0.0, dr, di;
      int t;

      /* Remove the known offset ahead of the filter */
      for (t = -MF_HALF; t <= MF_HALF; t++) {
        double turn = -2.0 * M_PI * cc->cfo_hz / fs * (centre - t - lag);
        double ar = rx[pol][0][centre - t], ai = rx[pol][1][centre - t];
        zr += mf_taps[t + MF_HALF] * (ar * cos(turn) - ai * sin(turn));
        zi += mf_taps[t + MF_HALF] * (ar * sin(turn) + ai * cos(turn));
      }
      dr = zr - tx[pol][0][k];
      di = zi - tx[pol][1][k];
      if (pol == 0) phase[count++] = atan2(zi * tx[pol][0][k] - zr * tx[pol][1][k], zr * tx[pol][0][k] + zi * tx[pol][1][k]);
      sig += tx[pol][0][k] * tx[pol][0][k] + tx[pol][1][k] * tx[pol][1][k];
      err += dr * dr + di * di;
      /* Count bit errors through the label table, or sign errors on frame symbols */
      if (payload[k]) {
        int best = 0, n, wrong;
        double best_distance = 1e30;
        for (n = 0; n < points; n++) {
          double ex = zr / scale - point_i[n] * grid, ey = zi / scale - point_q[n] * grid;
          if (ex * ex + ey * ey < best_distance) {
            best_distance = ex * ex + ey * ey;
            best = n;
          }
        }
        for (wrong = cfg.label[cc->format][best] ^ bits[2 * k + pol]; wrong; wrong >>= 1) *errors += wrong & 1;
      } else if (((zr < 0) | ((zi < 0) << 1)) != bits[2 * k + pol]) {
        (*errors)++;
      }
    }
  }

  /* Mean square phase change over lag_symbols symbols */
  phase_lag_power = 0.0;
  for (k = lag_symbols; k < count; k++) {
    double step = phase[k] - phase[k - lag_symbols];
    while (step > M_PI) step -= 2.0 * M_PI;
    while (step < -M_PI) step += 2.0 * M_PI;
    phase_lag_power += step * step / (count - lag_symbols);
  }
  free(phase);
  free(bits);
  free(payload);
  build_matched_filter();

  for (pol = 0; pol < 2; pol++)
    for (k = 0; k < 2; k++) {
      free(rx[pol][k]);
      free(tx[pol][k]);
    }
  msl_cdc_destroy(cdc);
  msl_channel_destroy(ch);
  free(out);
  free(cin);
  free(cout);
  return 10.0 * log10(sig / err);
}

/* A format change named in advance takes effect at the next superframe start */
static void test_format_switch(void) {
  msl_channel_cfg_t cfg;
  msl_channel_t *ch;
  msl_channel_out_t *out = (msl_channel_out_t *)calloc(1, sizeof(*out));
  int b, k, ok = 1;
  msl_channel_defaults(&cfg, 32);
  cfg.start_symbol = 8000;
  ch = msl_channel_create(&cfg);
  msl_channel_set(ch, "next_format", MSL_FMT_QAM64);
  for (b = 0; b < 20; b++) {
    msl_channel_step(ch, 0, out);
    for (k = 0; k < 32; k++) {
      long long symbol = out->tx_symbol + k;
      int format = (out->info[k] >> MSL_INFO_FMT_LSB) & 3;
      int position = out->info[k] >> MSL_INFO_SFPOS_LSB;
      if (position != (int)((8000 + symbol) % MSL_SF_LEN)) ok = 0;
      if (format != (symbol < 192 ? MSL_FMT_QPSK : MSL_FMT_QAM64)) ok = 0;
    }
  }
  check(ok, "next_format switches the transmitter at the next superframe start");
  msl_channel_destroy(ch);
  free(out);
}

static void test_channel(void) {
  char text[160];
  int errors;
  double snr;
  channel_case_t clean = {99.0, 0.0, 0.0, 0, 400, 0.0, 0.0, 0.0, MSL_FMT_QPSK};
  channel_case_t noisy = {12.0, 0.0, 0.0, 0, 400, 0.0, 0.0, 0.0, MSL_FMT_QPSK};
  channel_case_t offset = {99.0, 0.0, 2.5e9, 0, 400, 0.0, 0.0, 0.0, MSL_FMT_QPSK};
  channel_case_t dispersed = {99.0, 2000.0, 0.0, 1, 400, 0.0, 0.0, 0.0, MSL_FMT_QPSK};
  channel_case_t skewed = {99.0, 0.0, 0.0, 0, 400, 0.37, 0.0, 0.0, MSL_FMT_QPSK};
  channel_case_t clocked = {99.0, 0.0, 0.0, 0, 400, 0.0, 100.0, 0.0, MSL_FMT_QPSK};
  channel_case_t noisy_phase = {99.0, 0.0, 0.0, 0, 1200, 0.0, 0.0, 1.0e6, MSL_FMT_QPSK};
  channel_case_t formats[3] = {{99.0, 0.0, 0.0, 0, 400, 0.0, 0.0, 0.0, MSL_FMT_QAM16},
                               {99.0, 0.0, 0.0, 0, 400, 0.0, 0.0, 0.0, MSL_FMT_QAM32},
                               {99.0, 0.0, 0.0, 0, 400, 0.0, 0.0, 0.0, MSL_FMT_QAM64}};
  static const char *format_names[3] = {"16QAM", "32QAM", "64QAM"};
  int f;
  double expect;

  build_matched_filter();

  snr = run_channel(32, &clean, &errors);
  snprintf(text, sizeof(text), "clean channel: symbols recovered by a matched filter (SNR %.1f dB, %d errors)", snr, errors);
  check(errors == 0 && snr > 35.0, text);

  for (f = 0; f < 3; f++) {
    snr = run_channel(32, &formats[f], &errors);
    snprintf(text, sizeof(text), "clean %s: payload bits through the label table and frame signs recovered (SNR %.1f dB, %d errors)", format_names[f], snr, errors);
    check(errors == 0 && snr > 35.0, text);
  }

  snr = run_channel(32, &noisy, &errors);
  snprintf(text, sizeof(text), "AWGN at Es/N0 12 dB measured within 0.2 dB (%.2f dB)", snr);
  check(fabs(snr - 12.0) < 0.2, text);

  snr = run_channel(32, &offset, &errors);
  snprintf(text, sizeof(text), "2.5 GHz carrier offset removed by a known derotation (SNR %.1f dB)", snr);
  check(errors == 0 && snr > 35.0, text);

  snr = run_channel(128, &dispersed, &errors);
  snprintf(text, sizeof(text), "2000 ps/nm compensated by the fixed cdc model and a computed bank (SNR %.1f dB, %d errors)", snr, errors);
  check(errors == 0 && snr > 25.0, text);

  snr = run_channel(32, &skewed, &errors);
  snprintf(text, sizeof(text), "0.37-sample skew on every lane, sampled by a shifted matched filter (SNR %.1f dB)", snr);
  check(errors == 0 && snr > 35.0, text);

  snr = run_channel(32, &clocked, &errors);
  snprintf(text, sizeof(text), "100 ppm clock offset held by the synthesizer port (SNR %.1f dB after it settles)", snr);
  check(errors == 0 && snr > 35.0, text);

  /* Wiener phase noise: variance 2 pi linewidth T per symbol */
  snr = run_channel(32, &noisy_phase, &errors);
  expect = 50.0 * 2.0 * M_PI * 1.0e6 / (32 * 480.0e6);
  snprintf(text, sizeof(text), "1 MHz linewidth gives phase variance over 50 symbols within 15%% of %.4f rad^2 (%.4f)", expect, phase_lag_power);
  check(fabs(phase_lag_power / expect - 1.0) < 0.15, text);
}

/* Ingest with zero skew passes 2 a(m - 1), and an integer skew adds whole samples */
static void test_ingest(int p) {
  msl_ingest_model_t *m = msl_ingest_create(p);
  msl_ingest_in_t *in = (msl_ingest_in_t *)calloc(1, sizeof(msl_ingest_in_t));
  msl_ingest_out_t *out = (msl_ingest_out_t *)calloc(1, sizeof(msl_ingest_out_t));
  int s = 2 * p, blocks = 80, b, n, lane, ok = 1, valid_ok = 1;
  int *codes[4];
  char text[120];
  for (lane = 0; lane < 4; lane++) codes[lane] = (int *)calloc((size_t)(blocks + 20) * s, sizeof(int));

  /* Skew of 3 samples on XI, slow estimators */
  in->rst_n = 1;
  msl_cfg_set_field(in->reg_stg_cfg, MSL_CFG_ING_SKEW_LSB, MSL_W_SKEW, 3 << 6);
  msl_cfg_set_field(in->reg_stg_cfg, MSL_CFG_ING_DC_SHIFT_LSB, 4, 15);
  msl_cfg_set_field(in->reg_stg_cfg, MSL_CFG_ING_GS_SHIFT_LSB, 4, 15);
  for (b = 0; b < blocks + 11; b++) {
    in->seq_ing_apply = (b == 0);
    in->adc_valid = (b % 7) != 3;
    for (n = 0; n < s; n++) {
      for (lane = 0; lane < 4; lane++) {
        int code = (b < blocks) ? random_int(-40, 40) : 0;
        codes[lane][b * s + n] = in->adc_valid ? code : 0;
      }
      in->adc_xi[n] = codes[0][b * s + n];
      in->adc_xq[n] = codes[1][b * s + n];
      in->adc_yi[n] = codes[2][b * s + n];
      in->adc_yq[n] = codes[3][b * s + n];
    }
    msl_ingest_step(m, in, out);
    if (b >= 11 + 1 && b - 11 < 40) {
      int t = b - 11;
      if (out->ing_valid != ((t % 7) != 3)) valid_ok = 0;
      for (n = 0; n < s; n++) {
        long long at = (long long)t * s + n;
        if (out->ing_x[2 * n] != 2 * codes[0][at - 4] || out->ing_x[2 * n + 1] != 2 * codes[1][at - 1] ||
            out->ing_y[2 * n] != 2 * codes[2][at - 1] || out->ing_y[2 * n + 1] != 2 * codes[3][at - 1])
          ok = 0;
      }
    }
  }
  /* Reset for two cycles in traffic: nothing valid until block 0 after reset comes out */
  {
    int cycle, reset_ok = 1;
    in->adc_valid = 1;
    for (cycle = 0; cycle < 30; cycle++) {
      in->rst_n = !(cycle == 10 || cycle == 11);
      msl_ingest_step(m, in, out);
      if (cycle >= 10 && cycle < 12 + 11 && out->ing_valid) reset_ok = 0;
      if (cycle >= 12 + 11 && !out->ing_valid) reset_ok = 0;
    }
    snprintf(text, sizeof(text), "P=%d ingest reset clears every block in flight", p);
    check(reset_ok, text);
  }

  snprintf(text, sizeof(text), "P=%d ingest passes 2 a(m - 1 - I) after 11 cycles", p);
  check(ok, text);
  snprintf(text, sizeof(text), "P=%d ingest valid follows adc_valid by 11 cycles", p);
  check(valid_ok, text);
  for (lane = 0; lane < 4; lane++) free(codes[lane]);
  free(in);
  free(out);
  msl_ingest_destroy(m);
}

/* Group delay of stored banks at the carrier offset, before and after a bank change */
static double bank_delay(const uint32_t *bank, int n, double nu0) {
  int k0 = (int)floor(nu0 * n + n) % n, k1 = (k0 + 1) % n;
  double p0 = atan2((int16_t)(bank[k0] >> 16), (int16_t)(bank[k0] & 0xffff));
  double p1 = atan2((int16_t)(bank[k1] >> 16), (int16_t)(bank[k1] & 0xffff));
  double step = p1 - p0;
  while (step > M_PI) step -= 2.0 * M_PI;
  while (step < -M_PI) step += 2.0 * M_PI;
  return -step * n / (2.0 * M_PI);
}

static void test_bank_delay(void) {
  const int p = 128, n = 512;
  const double cfo = 2.5e9, nu0 = cfo / (2.0 * p * 480.0e6);
  uint32_t old_bank[MSL_NFFT_MAX], new_bank[MSL_NFFT_MAX], plain_bank[MSL_NFFT_MAX];
  double d_new = msl_channel_cd_delay(p, n / 4.0, 1000.0, 1400.0, 1550.0, cfo);
  double before, after, plain;
  char text[160];
  msl_channel_cd_bank(p, 1000.0, 1550.0, n / 4.0, old_bank);
  msl_channel_cd_bank(p, 1400.0, 1550.0, d_new, new_bank);
  msl_channel_cd_bank(p, 1400.0, 1550.0, n / 4.0, plain_bank);
  before = bank_delay(old_bank, n, nu0);
  after = bank_delay(new_bank, n, nu0);
  plain = bank_delay(plain_bank, n, nu0);
  snprintf(text, sizeof(text), "bank change 1000 to 1400 ps/nm keeps the group delay at 2.5 GHz (%.3f and %.3f samples, %.3f without the linear phase)", before, after, plain);
  check(fabs(after - before) < 0.05 && fabs(plain - before) > 0.5, text);
}

/* No RDE threshold is a sum of two squares of 10-bit parts */
static void test_rde_thresholds(void) {
  static const int thresholds[] = {24576, 57344, 13824, 32256, 50688, 69120, 9600, 22400,
                                   35200, 48000, 67200, 86400, 105600, 137600};
  int a, b, k, hits = 0;
  for (a = 0; a <= 512; a++)
    for (b = a; b <= 512; b++)
      for (k = 0; k < (int)(sizeof(thresholds) / sizeof(thresholds[0])); k++)
        if (a * a + b * b == thresholds[k]) hits++;
  check(hits == 0, "no RDE threshold equals re^2 + im^2 of a 10-bit symbol");
}

/* DC removal worked by hand: code 10 on XI at k = 1, P = 32 */
static void test_ingest_dc(void) {
  msl_ingest_model_t *m = msl_ingest_create(32);
  msl_ingest_in_t *in = (msl_ingest_in_t *)calloc(1, sizeof(*in));
  msl_ingest_out_t *out = (msl_ingest_out_t *)calloc(1, sizeof(*out));
  static const int expect[6] = {20, 20, 20, 10, 5, 3};
  int b, n, ok = 1;
  in->rst_n = 1;
  in->adc_valid = 1;
  msl_cfg_set_field(in->reg_stg_cfg, MSL_CFG_ING_DC_SHIFT_LSB, 4, 1);
  for (n = 0; n < 64; n++) in->adc_xi[n] = 10;
  for (b = 0; b < 17; b++) {
    in->seq_ing_apply = (b == 0);
    msl_ingest_step(m, in, out);
    if (b >= 11) {
      for (n = (b == 11) ? 1 : 0; n < 64; n++)
        if (out->ing_x[2 * n] != expect[b - 11] || out->ing_x[2 * n + 1] != 0) ok = 0;
      if (b == 11 && out->ing_x[0] != 0) ok = 0;
    }
  }
  check(ok, "ingest DC removal of a constant code follows the hand-worked values 20, 20, 20, 10, 5, 3");
  msl_ingest_destroy(m);
  free(in);
  free(out);
}

/* Timing load, whole-sample delay, half-sample phase and the range flag */
static void test_timing(int p) {
  msl_timing_model_t *m = msl_timing_create(p);
  msl_timing_in_t *in = (msl_timing_in_t *)calloc(1, sizeof(msl_timing_in_t));
  msl_timing_out_t *out = (msl_timing_out_t *)calloc(1, sizeof(msl_timing_out_t));
  int s = 2 * p, blocks = 40, b, n, ok_int = 1, ok_half = 1, ok_range = 1, ok_tag = 1;
  int *samples = (int *)calloc((size_t)(blocks + 20) * s, sizeof(int));
  char text[120];

  in->rst_n = 1;
  for (b = 0; b < blocks + 9; b++) {
    for (n = 0; n < s; n++) {
      int value = random_int(-200, 200);
      samples[b * s + n] = value;
      in->ing_x[2 * n] = value;
      in->ing_x[2 * n + 1] = -value;
      in->ing_y[2 * n] = value;
      in->ing_y[2 * n + 1] = value / 2;
    }

    /* Load D = 5 in cycle 0 and D = 7, mu = 1/2 in cycle 20; push past TMAX in cycle 30 */
    in->reg_tim_load = (b == 0 || b == 20 || b == 30);
    in->reg_tim_delay = (b == 0) ? 5 : (b == 20 ? 7 : (1 << (msl_clog2(2 * p) + 1)) - 1);
    in->reg_tim_phase = (b == 20) ? 32768 : 0;
    in->seq_tag = b & 0x3fff;
    msl_timing_step(m, in, out);
    if (b >= 1 && out->tim_tag != ((b - 1) & 0x3fff)) ok_tag = 0;
    if (b - 9 >= 4 && b - 9 < 22) {
      int t = b - 9;
      for (n = 0; n < s; n++)
        if (out->tim_x[2 * n] != samples[t * s + n - 5] || out->tim_x[2 * n + 1] != -samples[t * s + n - 5]) ok_int = 0;
    }
    if (b - 9 >= 23 && b - 9 < 33) {
      int t = b - 9;
      for (n = 0; n < s; n++) {
        long long at = (long long)t * s + n;
        int64_t y = -1024LL * (samples[at - 6] + samples[at - 9]) + 5120LL * (samples[at - 7] + samples[at - 8]);
        if (out->tim_x[2 * n] != (int)msl_sat((y + 4096) >> 13, 10)) ok_half = 0;
      }
    }
    if (out->tim_range_err != (b == 34)) ok_range = 0;
  }
  /* One TED of 16 * 65536 at kp = 4, ki = 2: D steps down by one, F = -2^30, port -262144 */
  {
    int cycle, step_ok = 1;
    memset(in, 0, sizeof(*in));
    in->rst_n = 1;
    msl_cfg_set_field(in->reg_stg_cfg, MSL_CFG_TIM_KP_LSB, MSL_W_GAIN, 4);
    msl_cfg_set_field(in->reg_stg_cfg, MSL_CFG_TIM_KI_LSB, MSL_W_GAIN, 2);
    for (cycle = 0; cycle < 12; cycle++) {
      int status_d, status_mu, freq;
      in->seq_tim_apply = in->reg_tim_load = (cycle == 0);
      in->reg_tim_delay = 10;
      in->seq_tim_loop_en = 1;
      in->cdc_ted_valid = (cycle == 2);
      in->cdc_ted = 16 * 65536;
      msl_timing_step(m, in, out);
      status_d = (int)((out->tim_status >> 16) & 0x3ff);
      status_mu = (int)(out->tim_status & 0xffff);
      freq = (int)msl_wrap(out->tim_freq_corr, MSL_W_FCORR);
      if (cycle >= 5 && freq != -262144) step_ok = 0;
      if (cycle < 5 && freq != 0) step_ok = 0;
      if (cycle >= 5 && (status_d != (cycle >= 7 ? 9 : 10) || status_mu != 0)) step_ok = 0;
    }
    snprintf(text, sizeof(text), "P=%d timing TED step lowers D by one for block c + 3 and gives -262144 from c + 3", p);
    check(step_ok, text);
  }

  /* Both ends of the NCO range reach into blocks t - 2 and t + 1 */
  {
    int ends[2] = {-32, s + 31}, e, cycle, ends_ok = 1;
    for (e = 0; e < 2; e++) {
      msl_timing_model_t *edge = msl_timing_create(p);
      memset(in, 0, sizeof(*in));
      in->rst_n = 1;
      for (cycle = 0; cycle < 30; cycle++) {
        for (n = 0; n < s; n++) {
          samples[cycle * s + n] = random_int(-500, 500);
          in->ing_x[2 * n] = samples[cycle * s + n];
          in->ing_y[2 * n + 1] = -samples[cycle * s + n];
        }
        in->reg_tim_load = (cycle == 0);
        in->reg_tim_delay = ends[e];
        msl_timing_step(edge, in, out);
        if (cycle - 9 >= 5) {
          int t = cycle - 9;
          for (n = 0; n < s; n++) {
            long long at = (long long)t * s + n - ends[e];
            if (out->tim_x[2 * n] != samples[at] || out->tim_y[2 * n + 1] != -samples[at]) ends_ok = 0;
          }
        }
      }
      msl_timing_destroy(edge);
    }
    snprintf(text, sizeof(text), "P=%d timing at D = -32 and D = S + 31 gives x(m - D)", p);
    check(ends_ok, text);
  }

  snprintf(text, sizeof(text), "P=%d timing with D = 5 gives x(m - 5) after 9 cycles", p);
  check(ok_int, text);
  snprintf(text, sizeof(text), "P=%d timing with mu = 1/2 gives the Farrow midpoint", p);
  check(ok_half, text);
  snprintf(text, sizeof(text), "P=%d timing range flag 4 cycles after a clamped load", p);
  check(ok_range, text);
  snprintf(text, sizeof(text), "P=%d timing tag follows seq_tag by one cycle", p);
  check(ok_tag, text);
  free(samples);
  free(in);
  free(out);
  msl_timing_destroy(m);
}

/* Start taps give symbol k = sample 2k - (C - 1), eight cycles later */
static void test_equalizer(int p) {
  msl_equalizer_model_t *m = msl_equalizer_create(p);
  msl_equalizer_in_t *in = (msl_equalizer_in_t *)calloc(1, sizeof(msl_equalizer_in_t));
  msl_equalizer_out_t *out = (msl_equalizer_out_t *)calloc(1, sizeof(msl_equalizer_out_t));
  int s = 2 * p, blocks = 30, b, n, k, ok = 1, ok_snap = 1;
  int back = (m ? ((p == 64) ? 11 : 15) : 15) / 2 - 1;
  int *samples = (int *)calloc((size_t)(blocks + 20) * s * 2, sizeof(int));
  char text[120];

  in->rst_n = 1;
  for (b = 0; b < blocks + 8; b++) {
    for (n = 0; n < s; n++) {
      int re = random_int(-300, 300), im = random_int(-300, 300);
      samples[2 * (b * s + n)] = re;
      samples[2 * (b * s + n) + 1] = im;
      in->cdc_x[2 * n] = re;
      in->cdc_x[2 * n + 1] = im;
      in->cdc_y[2 * n] = im;
      in->cdc_y[2 * n + 1] = re;
    }
    in->cdc_tag = 1 | (b << MSL_TAG_BIDX_LSB);
    in->reg_eq_snap = (b == 12);
    in->reg_eq_tap_addr = (b == 13) ? back + 1 : 0;
    msl_equalizer_step(m, in, out);
    if (b == 14 && out->eq_tap_rdata != 0x4000) ok_snap = 0;
    if (b - 8 >= 1) {
      int t = b - 8;
      for (k = 0; k < p; k++) {
        long long at = (long long)t * s + 2 * k - back;
        if (out->eq_x[2 * k] != samples[2 * at] || out->eq_x[2 * k + 1] != samples[2 * at + 1] ||
            out->eq_y[2 * k] != samples[2 * at + 1] || out->eq_y[2 * k + 1] != samples[2 * at])
          ok = 0;
      }
      if (out->eq_tag != (1 | (t << MSL_TAG_BIDX_LSB))) ok = 0;
    }
  }
  snprintf(text, sizeof(text), "P=%d equalizer start taps pass sample 2k - %d after 8 cycles", p, back);
  check(ok, text);
  msl_equalizer_destroy(m);

  /* A swap pulse in cycle 10 exchanges the outputs from the block of cycle 11 on */
  {
    int swap_ok = 1;
    m = msl_equalizer_create(p);
    memset(in, 0, sizeof(*in));
    in->rst_n = 1;
    for (b = 0; b < 30; b++) {
      for (n = 0; n < 2 * s; n++) {
        in->cdc_x[n] = 100 + (n & 7);
        in->cdc_y[n] = -200 - (n & 7);
      }
      in->cdc_tag = 1;
      in->seq_eq_swap = (b == 10);
      msl_equalizer_step(m, in, out);
      if (b >= 9) {
        int swapped = (b - 8) >= 11;
        for (k = 0; k < 2 * p; k++) {
          int from_x = 100 + ((2 * (2 * (k / 2) - back) + (k & 1)) & 7);
          int from_y = -200 - ((2 * (2 * (k / 2) - back) + (k & 1)) & 7);
          if (out->eq_x[k] != (swapped ? from_y : from_x) || out->eq_y[k] != (swapped ? from_x : from_y)) swap_ok = 0;
        }
      }
    }
    snprintf(text, sizeof(text), "P=%d equalizer swap exchanges the outputs from the next block on", p);
    check(swap_ok, text);
    msl_equalizer_destroy(m);
  }

  /* One DD update from a single error on symbol 0 of X, first used exactly E + 17 blocks later */
  {
    const int taps = (p == 64) ? 11 : 15, centre = (taps - 1) / 2, err_latency = 35;
    const int block_n = 20, first_use = block_n + 8 + err_latency + 9;
    int first_change = -1, tap_ok = 1;
    int *kept = (int *)calloc((size_t)4 * s, sizeof(int));
    m = msl_equalizer_create(p);
    msl_equalizer_set_err_latency(m, err_latency);
    memset(in, 0, sizeof(*in));
    in->rst_n = 1;
    for (b = 0; b < first_use + 20; b++) {
      for (n = 0; n < s; n++) {
        int re = random_int(-300, 300), im = random_int(-300, 300);
        samples[2 * ((b % 40) * s + n)] = re;
        samples[2 * ((b % 40) * s + n) + 1] = im;
        in->cdc_x[2 * n] = re;
        in->cdc_x[2 * n + 1] = im;
        in->cdc_y[2 * n] = -im;
        in->cdc_y[2 * n + 1] = re;
      }
      if (b == block_n - 1 || b == block_n) memcpy(kept + (b - block_n + 1) * 2 * s, in->cdc_x, 2 * s * sizeof(int));
      in->cdc_tag = 1 | ((b == 0) << MSL_TAG_COMMIT);
      in->seq_eq_mode = (b == block_n) ? MSL_EQ_MODE_DD : MSL_EQ_MODE_HOLD;
      in->cpr_err_valid = (b == block_n + 8 + err_latency);
      in->cpr_err_x[0] = in->cpr_err_valid ? 100 : 0;
      in->cpr_err_x[1] = in->cpr_err_valid ? -37 : 0;
      in->reg_eq_snap = (b == first_use);
      in->reg_eq_tap_addr = b - first_use - 1;
      msl_equalizer_step(m, in, out);

      /* Block b - 8 left the filter with the start taps unless the taps changed */
      if (b >= 9 && first_change < 0) {
        int src = b - 8;
        for (k = 0; k < p && first_change < 0; k++) {
          int at = ((src % 40) * s + 2 * k - back + 40 * s) % (40 * s);
          if (out->eq_x[2 * k] != samples[2 * at] || out->eq_x[2 * k + 1] != samples[2 * at + 1]) first_change = src;
        }
      }

      /* Taps xx from the snapshot against acc = start - sat32(g * 2^12), g = sum of e_k * conj(x[2k + 1 - t]).
         Every error carries the pin error j floor(z_k / 32) of output symbol z_k = x[2k - back], because the
         start taps give a real positive centre determinant, and symbol 0 adds 100 - 37j. */
      if (b > first_use + 1 && b <= first_use + 1 + taps) {
        int tap = b - first_use - 2, j;
        int64_t gr = 0, gi = 0;
        for (j = 0; j < MSL_G; j++) {
          int64_t zr = kept[2 * (s + 2 * j - back)], zi = kept[2 * (s + 2 * j - back) + 1];
          int64_t er = -msl_shr_floor(zi, 5) + (j == 0 ? 100 : 0), ei = msl_shr_floor(zr, 5) + (j == 0 ? -37 : 0);
          int64_t xr = kept[2 * (s + 2 * j + 1 - tap)], xi = kept[2 * (s + 2 * j + 1 - tap) + 1];
          gr += er * xr + ei * xi;
          gi += ei * xr - er * xi;
        }
        int64_t ar = (tap == centre ? ((int64_t)1 << 30) : 0) - msl_sat(gr * 4096, 32);
        int64_t ai = -msl_sat(gi * 4096, 32);
        uint32_t expect_word = ((uint32_t)((ai >> 16) & 0xffff) << 16) | (uint32_t)((ar >> 16) & 0xffff);
        if (out->eq_tap_rdata != expect_word) tap_ok = 0;
      }
    }
    snprintf(text, sizeof(text), "P=%d equalizer DD update first used by block n + L_EQ + %d + 9 (seen %d, expected %d)", p, err_latency, first_change, first_use);
    check(first_change == first_use, text);
    snprintf(text, sizeof(text), "P=%d equalizer DD update gives acc - sat32(g 2^(12 - mu)) on every xx tap", p);
    check(tap_ok, text);
    free(kept);
  }
  snprintf(text, sizeof(text), "P=%d equalizer snapshot reads the centre tap as 0x4000", p);
  check(ok_snap, text);
  free(samples);
  free(in);
  free(out);
  msl_equalizer_destroy(m);
}

/* Identity banks pass the input through in L_CDC cycles, and a bank swap follows TAG_PRE */
static void test_cdc(int p) {
  msl_cdc_model_t *m = msl_cdc_create(p);
  msl_cdc_in_t *in = (msl_cdc_in_t *)calloc(1, sizeof(msl_cdc_in_t));
  msl_cdc_out_t *out = (msl_cdc_out_t *)calloc(1, sizeof(msl_cdc_out_t));
  int s = 2 * p, latency = msl_cdc_latency(m), blocks = 20, b, n, worst_edge = 0, ok_tag = 1, ok_bank = 1;
  int lag_bank = 3 * msl_clog2(4 * p) + 1;
  int *samples = (int *)calloc((size_t)(blocks + latency + 2) * s * 2, sizeof(int));
  char text[120];

  in->rst_n = 1;
  msl_cfg_set_field(in->reg_stg_cfg, MSL_CFG_CD_BANK_LSB, 1, 1);
  for (b = 0; b < blocks + latency; b++) {
    for (n = 0; n < 2 * s; n++) {
      samples[b * 2 * s + n] = random_int(-400, 400);
      in->tim_x[n] = samples[b * 2 * s + n];
      in->tim_y[n] = -samples[b * 2 * s + n];
    }
    in->tim_tag = 1 | ((b == 5) << MSL_TAG_PRE) | ((b & 0xff) << MSL_TAG_BIDX_LSB);
    msl_cdc_step(m, in, out);
    if (b >= latency + 1) {
      int t = b - latency;
      for (n = 0; n < 2 * s; n++) {
        int e = abs(out->cdc_x[n] - samples[t * 2 * s + n]);
        if (e > worst_edge) worst_edge = e;
      }
      if (out->cdc_tag != (1 | ((t == 5) << MSL_TAG_PRE) | ((t & 0xff) << MSL_TAG_BIDX_LSB))) ok_tag = 0;
    }
    if (out->cdc_bank_active != (b >= 5 + lag_bank)) ok_bank = 0;
  }
  snprintf(text, sizeof(text), "P=%d cdc identity bank returns every lane within 1 LSB after L_CDC = %d (worst %d)", p, latency, worst_edge);
  check(worst_edge <= 1, text);
  snprintf(text, sizeof(text), "P=%d cdc tag delayed by L_CDC unchanged", p);
  check(ok_tag, text);
  snprintf(text, sizeof(text), "P=%d cdc_bank_active switches L_BANK after TAG_PRE", p);
  check(ok_bank, text);
  free(samples);
  free(in);
  free(out);
  msl_cdc_destroy(m);
}

/* Fixed and float chains of the sample-domain units on the same ADC codes */
static void test_float(int p, double cd_ps_nm) {
  msl_channel_cfg_t cfg;
  msl_channel_t *ch;
  msl_channel_out_t *cho = (msl_channel_out_t *)calloc(1, sizeof(msl_channel_out_t));
  msl_ingest_model_t *ing = msl_ingest_create(p);
  msl_timing_model_t *tim = msl_timing_create(p);
  msl_cdc_model_t *cdc = msl_cdc_create(p);
  msl_equalizer_model_t *eq = msl_equalizer_create(p);
  msl_ingest_float_t *fing = msl_ingest_float_create(p);
  msl_timing_float_t *ftim = msl_timing_float_create(p);
  msl_cdc_float_t *fcdc = msl_cdc_float_create(p);
  msl_equalizer_float_t *feq = msl_equalizer_float_create(p);
  msl_ingest_in_t *ii = (msl_ingest_in_t *)calloc(1, sizeof(*ii));
  msl_ingest_out_t *io = (msl_ingest_out_t *)calloc(1, sizeof(*io));
  msl_timing_in_t *ti = (msl_timing_in_t *)calloc(1, sizeof(*ti));
  msl_timing_out_t *to = (msl_timing_out_t *)calloc(1, sizeof(*to));
  msl_cdc_in_t *ci = (msl_cdc_in_t *)calloc(1, sizeof(*ci));
  msl_cdc_out_t *co = (msl_cdc_out_t *)calloc(1, sizeof(*co));
  msl_equalizer_in_t *ei = (msl_equalizer_in_t *)calloc(1, sizeof(*ei));
  msl_equalizer_out_t *eo = (msl_equalizer_out_t *)calloc(1, sizeof(*eo));
  msl_ingest_fin_t *fii = (msl_ingest_fin_t *)calloc(1, sizeof(*fii));
  msl_ingest_fout_t *fio = (msl_ingest_fout_t *)calloc(1, sizeof(*fio));
  msl_timing_fin_t *fti = (msl_timing_fin_t *)calloc(1, sizeof(*fti));
  msl_timing_fout_t *fto = (msl_timing_fout_t *)calloc(1, sizeof(*fto));
  msl_cdc_fin_t *fci = (msl_cdc_fin_t *)calloc(1, sizeof(*fci));
  msl_cdc_fout_t *fco = (msl_cdc_fout_t *)calloc(1, sizeof(*fco));
  msl_equalizer_fin_t *fei = (msl_equalizer_fin_t *)calloc(1, sizeof(*fei));
  msl_equalizer_fout_t *feo = (msl_equalizer_fout_t *)calloc(1, sizeof(*feo));
  uint32_t bank[MSL_NFFT_MAX];
  int s = 2 * p, blocks = 300, warm = 120, b, n, k, unit;
  double sig[4] = {0, 0, 0, 0}, diff[4] = {0, 0, 0, 0};
  static const char *names[4] = {"ingest", "timing", "cdc", "equalizer"};
  char text[160];

  msl_channel_defaults(&cfg, p);
  cfg.seed = 1002;
  cfg.cd_ps_nm = cd_ps_nm;
  cfg.pol_theta = 0.3;
  cfg.skew[1] = 0.25;
  ch = msl_channel_create(&cfg);

  /* Settings: fast DC and GS estimators, XQ skew of 16/64, D = 3 with mu = 5/64 */
  msl_cfg_set_field(ii->reg_stg_cfg, MSL_CFG_ING_SKEW_LSB + MSL_W_SKEW, MSL_W_SKEW, 16);
  msl_cfg_set_field(ii->reg_stg_cfg, MSL_CFG_ING_DC_SHIFT_LSB, 4, 3);
  msl_cfg_set_field(ii->reg_stg_cfg, MSL_CFG_ING_GS_SHIFT_LSB, 4, 4);
  memcpy(fii->reg_stg_cfg, ii->reg_stg_cfg, sizeof(ii->reg_stg_cfg));
  ii->rst_n = fii->rst_n = ti->rst_n = fti->rst_n = ci->rst_n = fci->rst_n = ei->rst_n = fei->rst_n = 1;
  msl_channel_cd_bank(p, cd_ps_nm, 1550.0, s / 2.0, bank);

  for (b = 0; b < blocks + 4 * p; b++) {
    int loading = b < 4 * p;
    ci->reg_cd_wr_en = fci->reg_cd_wr_en = loading;
    ci->reg_cd_wr_addr = fci->reg_cd_wr_addr = loading ? b : 0;
    ci->reg_cd_wr_data = fci->reg_cd_wr_data = loading ? bank[b] : 0;
    ii->seq_ing_apply = fii->seq_ing_apply = (b == 0);
    ti->reg_tim_load = fti->reg_tim_load = (b == 0);
    ti->reg_tim_delay = fti->reg_tim_delay = 3;
    ti->reg_tim_phase = fti->reg_tim_phase = 5 * 1024;
    ti->seq_tag = fti->seq_tag = 1;

    /* Wire each chain from the outputs of the previous cycle */
    msl_channel_step(ch, 0, cho);
    ii->adc_valid = fii->adc_valid = 1;
    for (n = 0; n < s; n++) {
      ii->adc_xi[n] = cho->adc[0][n];
      ii->adc_xq[n] = cho->adc[1][n];
      ii->adc_yi[n] = cho->adc[2][n];
      ii->adc_yq[n] = cho->adc[3][n];
      fii->adc_xi[n] = cho->adc[0][n];
      fii->adc_xq[n] = cho->adc[1][n];
      fii->adc_yi[n] = cho->adc[2][n];
      fii->adc_yq[n] = cho->adc[3][n];
    }
    msl_ingest_peek(ing, 1, io);
    msl_ingest_float_peek(fing, 1, fio);
    msl_timing_peek(tim, 1, to);
    msl_timing_float_peek(ftim, 1, fto);
    msl_cdc_peek(cdc, 1, co);
    msl_cdc_float_peek(fcdc, 1, fco);
    msl_equalizer_peek(eq, 1, eo);
    msl_equalizer_float_peek(feq, 1, feo);

    for (n = 0; n < 2 * s; n++) {
      ti->ing_x[n] = io->ing_x[n];
      ti->ing_y[n] = io->ing_y[n];
      fti->ing_x[n] = fio->ing_x[n];
      fti->ing_y[n] = fio->ing_y[n];
      ci->tim_x[n] = to->tim_x[n];
      ci->tim_y[n] = to->tim_y[n];
      fci->tim_x[n] = fto->tim_x[n];
      fci->tim_y[n] = fto->tim_y[n];
      ei->cdc_x[n] = co->cdc_x[n];
      ei->cdc_y[n] = co->cdc_y[n];
      fei->cdc_x[n] = fco->cdc_x[n];
      fei->cdc_y[n] = fco->cdc_y[n];
    }
    ci->tim_tag = to->tim_tag;
    fci->tim_tag = fto->tim_tag;
    ei->cdc_tag = co->cdc_tag;
    fei->cdc_tag = fco->cdc_tag;

    /* Compare each boundary once the pipeline is full */
    if (b >= 4 * p + warm) {
      for (n = 0; n < 2 * s; n++) {
        double a[3][2] = {{(double)io->ing_x[n], fio->ing_x[n]},
                          {(double)to->tim_x[n], fto->tim_x[n]},
                          {(double)co->cdc_x[n], fco->cdc_x[n]}};
        for (unit = 0; unit < 3; unit++) {
          sig[unit] += a[unit][1] * a[unit][1];
          diff[unit] += (a[unit][0] - a[unit][1]) * (a[unit][0] - a[unit][1]);
        }
      }
      for (k = 0; k < 2 * p; k++) {
        sig[3] += feo->eq_x[k] * feo->eq_x[k];
        diff[3] += (eo->eq_x[k] - feo->eq_x[k]) * (eo->eq_x[k] - feo->eq_x[k]);
      }
    }

    msl_ingest_step(ing, ii, io);
    msl_ingest_float_step(fing, fii, fio);
    msl_timing_step(tim, ti, to);
    msl_timing_float_step(ftim, fti, fto);
    msl_cdc_step(cdc, ci, co);
    msl_cdc_float_step(fcdc, fci, fco);
    msl_equalizer_step(eq, ei, eo);
    msl_equalizer_float_step(feq, fei, feo);
  }

  /* Each boundary adds little more than its own output rounding, about 45 dB below the signal */
  for (unit = 0; unit < 4; unit++) {
    double ratio = 10.0 * log10(sig[unit] / (diff[unit] + 1e-30));
    snprintf(text, sizeof(text), "P=%d %g ps/nm: fixed %s differs from its float twin by more than 35 dB below the signal (%.1f dB)", p, cd_ps_nm, names[unit], ratio);
    check(ratio > 35.0 && sig[unit] > 0.0, text);
  }

  msl_channel_destroy(ch);
  msl_ingest_destroy(ing);
  msl_timing_destroy(tim);
  msl_cdc_destroy(cdc);
  msl_equalizer_destroy(eq);
  msl_ingest_float_destroy(fing);
  msl_timing_float_destroy(ftim);
  msl_cdc_float_destroy(fcdc);
  msl_equalizer_float_destroy(feq);
  free(cho);
  free(ii);
  free(io);
  free(ti);
  free(to);
  free(ci);
  free(co);
  free(ei);
  free(eo);
  free(fii);
  free(fio);
  free(fti);
  free(fto);
  free(fci);
  free(fco);
  free(fei);
  free(feo);
}

/* Closed timing loop: channel with a clock offset, ingest, timing, cdc and back */
static void test_timing_loop(void) {
  const int p = 32, s = 64, blocks = 20000;
  msl_channel_cfg_t cfg;
  msl_channel_t *ch;
  msl_channel_out_t *co = (msl_channel_out_t *)calloc(1, sizeof(*co));
  msl_ingest_model_t *ing = msl_ingest_create(p);
  msl_timing_model_t *tim = msl_timing_create(p);
  msl_cdc_model_t *cdc = msl_cdc_create(p);
  msl_ingest_in_t *ii = (msl_ingest_in_t *)calloc(1, sizeof(*ii));
  msl_ingest_out_t *io = (msl_ingest_out_t *)calloc(1, sizeof(*io));
  msl_timing_in_t *ti = (msl_timing_in_t *)calloc(1, sizeof(*ti));
  msl_timing_out_t *to = (msl_timing_out_t *)calloc(1, sizeof(*to));
  msl_cdc_in_t *ci = (msl_cdc_in_t *)calloc(1, sizeof(*ci));
  msl_cdc_out_t *cdo = (msl_cdc_out_t *)calloc(1, sizeof(*cdo));
  double ppm = 0.0, delay_mark = 0.0, delay_end = 0.0;
  int b, n, range_errors = 0;
  char text[160];

  msl_channel_defaults(&cfg, p);
  cfg.seed = 1003;
  cfg.clock_ppm = 20.0;
  cfg.awgn_on = 1;
  cfg.esn0_db = 15.0;
  for (n = 0; n < 4; n++) cfg.skew[n] = 0.3;
  ch = msl_channel_create(&cfg);

  /* Gains kp = 1, ki = 0, loop enabled after 100 blocks */
  ii->rst_n = ti->rst_n = ci->rst_n = 1;
  msl_cfg_set_field(ti->reg_stg_cfg, MSL_CFG_TIM_KP_LSB, MSL_W_GAIN, 1);
  msl_cfg_set_field(ii->reg_stg_cfg, MSL_CFG_ING_DC_SHIFT_LSB, 4, 4);
  msl_cfg_set_field(ii->reg_stg_cfg, MSL_CFG_ING_GS_SHIFT_LSB, 4, 6);
  for (b = 0; b < blocks; b++) {
    msl_ingest_peek(ing, 1, io);
    msl_timing_peek(tim, 1, to);
    msl_cdc_peek(cdc, 1, cdo);
    msl_channel_step(ch, to->tim_freq_corr, co);
    for (n = 0; n < s; n++) {
      ii->adc_xi[n] = co->adc[0][n];
      ii->adc_xq[n] = co->adc[1][n];
      ii->adc_yi[n] = co->adc[2][n];
      ii->adc_yq[n] = co->adc[3][n];
    }
    ii->adc_valid = 1;
    ii->seq_ing_apply = ti->seq_tim_apply = ti->reg_tim_load = (b == 0);
    ti->reg_tim_delay = s / 2;
    memcpy(ti->ing_x, io->ing_x, sizeof(io->ing_x));
    memcpy(ti->ing_y, io->ing_y, sizeof(io->ing_y));
    ti->seq_tag = 1;
    ti->seq_tim_loop_en = b > 100;
    ti->cdc_ted = cdo->cdc_ted;
    ti->cdc_ted_valid = cdo->cdc_ted_valid;
    memcpy(ci->tim_x, to->tim_x, sizeof(to->tim_x));
    memcpy(ci->tim_y, to->tim_y, sizeof(to->tim_y));
    ci->tim_tag = to->tim_tag;
    msl_ingest_step(ing, ii, io);
    msl_timing_step(tim, ti, to);
    msl_cdc_step(cdc, ci, cdo);
    range_errors += to->tim_range_err;
    if (b == blocks - 5000) delay_mark = co->delay_samples;
  }
  delay_end = co->delay_samples;
  ppm = (double)msl_wrap(to->tim_freq_corr, MSL_W_FCORR) * cfg.synth_ppm_per_lsb;

  snprintf(text, sizeof(text), "timing loop cancels a 20 ppm clock offset through tim_freq_corr (%.2f ppm)", ppm);
  check(fabs(ppm + 20.0) < 1.0 && range_errors == 0, text);
  snprintf(text, sizeof(text), "timing loop holds the sampling phase over the last 5000 blocks (drift %.3f samples)", delay_end - delay_mark);
  check(fabs(delay_end - delay_mark) < 0.5, text);

  msl_channel_destroy(ch);
  msl_ingest_destroy(ing);
  msl_timing_destroy(tim);
  msl_cdc_destroy(cdc);
  free(co);
  free(ii);
  free(io);
  free(ti);
  free(to);
  free(ci);
  free(cdo);
}

/* CMA in the fixed equalizer and its float twin on a rotated polarization pair */
static void test_cma(void) {
  const int p = 32, s = 64, blocks = 3000;
  msl_channel_cfg_t cfg;
  msl_channel_t *ch;
  msl_channel_out_t *co = (msl_channel_out_t *)calloc(1, sizeof(*co));
  msl_equalizer_model_t *eq = msl_equalizer_create(p);
  msl_equalizer_float_t *feq = msl_equalizer_float_create(p);
  msl_equalizer_in_t *ei = (msl_equalizer_in_t *)calloc(1, sizeof(*ei));
  msl_equalizer_out_t *eo = (msl_equalizer_out_t *)calloc(1, sizeof(*eo));
  msl_equalizer_fin_t *fei = (msl_equalizer_fin_t *)calloc(1, sizeof(*fei));
  msl_equalizer_fout_t *feo = (msl_equalizer_fout_t *)calloc(1, sizeof(*feo));
  double spread[2] = {0, 0}, fspread[2] = {0, 0}, sig = 0.0, diff = 0.0;
  int b, n, k, half;
  char text[160];

  msl_channel_defaults(&cfg, p);
  cfg.seed = 1004;
  cfg.pol_theta = 0.5;
  cfg.awgn_on = 1;
  cfg.esn0_db = 20.0;
  ch = msl_channel_create(&cfg);

  ei->rst_n = fei->rst_n = 1;
  msl_cfg_set_field(ei->reg_stg_cfg, MSL_CFG_EQ_MU_CMA_LSB, 4, 9);
  memcpy(fei->reg_stg_cfg, ei->reg_stg_cfg, sizeof(ei->reg_stg_cfg));
  for (b = 0; b < blocks; b++) {
    msl_channel_step(ch, 0, co);
    for (n = 0; n < s; n++) {
      ei->cdc_x[2 * n] = 2 * co->adc[0][n];
      ei->cdc_x[2 * n + 1] = 2 * co->adc[1][n];
      ei->cdc_y[2 * n] = 2 * co->adc[2][n];
      ei->cdc_y[2 * n + 1] = 2 * co->adc[3][n];
    }
    for (n = 0; n < 2 * s; n++) {
      fei->cdc_x[n] = ei->cdc_x[n];
      fei->cdc_y[n] = ei->cdc_y[n];
    }
    ei->cdc_tag = fei->cdc_tag = (1 << MSL_TAG_VALID) | ((b == 0) << MSL_TAG_COMMIT);
    ei->seq_eq_mode = fei->seq_eq_mode = MSL_EQ_MODE_CMA;
    msl_equalizer_step(eq, ei, eo);
    msl_equalizer_float_step(feq, fei, feo);

    /* Radius spread in the first and last 300 blocks, and the fixed-float difference at the end */
    half = (b >= 100 && b < 400) ? 0 : ((b >= blocks - 300) ? 1 : -1);
    if (half < 0) continue;
    for (k = 0; k < 2 * p; k++) {
      const int *z = (k < p) ? &eo->eq_x[2 * k] : &eo->eq_y[2 * (k - p)];
      const double *fz = (k < p) ? &feo->eq_x[2 * k] : &feo->eq_y[2 * (k - p)];
      double r2 = (double)z[0] * z[0] + (double)z[1] * z[1];
      double fr2 = fz[0] * fz[0] + fz[1] * fz[1];
      spread[half] += (r2 - 32768.0) * (r2 - 32768.0) / (32768.0 * 32768.0 * 300 * 2 * p);
      fspread[half] += (fr2 - 32768.0) * (fr2 - 32768.0) / (32768.0 * 32768.0 * 300 * 2 * p);
      if (half == 1) {
        sig += fr2;
        diff += (z[0] - fz[0]) * (z[0] - fz[0]) + (z[1] - fz[1]) * (z[1] - fz[1]);
      }
    }
  }

  snprintf(text, sizeof(text), "CMA converges on a rotated pair: radius spread %.3f to %.4f fixed, %.3f to %.4f float", spread[0], spread[1], fspread[0], fspread[1]);
  check(spread[1] < 0.25 * spread[0] && fspread[1] < 0.25 * fspread[0], text);
  snprintf(text, sizeof(text), "CMA fixed and float outputs agree after 3000 blocks (difference %.1f dB below the signal)", 10.0 * log10(sig / (diff + 1e-30)));
  check(10.0 * log10(sig / (diff + 1e-30)) > 25.0, text);

  msl_channel_destroy(ch);
  msl_equalizer_destroy(eq);
  msl_equalizer_float_destroy(feq);
  free(co);
  free(ei);
  free(eo);
  free(fei);
  free(feo);
}

#ifdef __cplusplus
extern "C" {
#endif

int msl_model_self_test(void) {
  int p;
  printf("reference model self-test\n");
  for (p = 32; p <= 128; p *= 2) {
    test_fft(p);
    test_cdc(p);
    test_ingest(p);
    test_timing(p);
    test_equalizer(p);
  }
  test_ingest_dc();
  test_rde_thresholds();
  test_bank_delay();
  test_frame();
  test_format_switch();
  test_channel();
  test_float(32, 0.0);
  test_float(128, 1500.0);
  test_timing_loop();
  test_cma();
  return failures;
}

#ifdef __cplusplus
}
#endif

#ifdef MSL_MODEL_STANDALONE
int main(void) {
  int failures = msl_model_self_test();
  if (failures) printf("TEST FAILED: %d checks\n", failures);
  else printf("TEST PASSED\n");
  return failures ? 1 : 0;
}
#endif
