/* Whole-receiver accuracy against the floating-point chain */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "msl_channel.h"
#include "msl_model.h"
#include "msl_model_float_frame.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define RXA_LINEWIDTH_HZ 200e3
#define RXA_CLOCK_HZ 480e6
#define RXA_WINDOW_CODE 2
#define RXA_TARGET_BER 1e-2
#define RXA_MAX_PENALTY_DB 0.3
#define RXA_POINTS 11
#define RXA_STEP_DB 0.5
#define RXA_FLUSH_BLOCKS 160
#define RXA_SPAN 32
#define RXA_ERR_RING 64
#define RXA_Z95 1.959963984540054

/* Settings of the locked receiver, as the top-level tests write them */
#define RXA_MU_DD 8
#define RXA_KC 6
#define RXA_KP 1
#define RXA_KI 3
#define RXA_LOSS_N 4

/* Use the largest LLR scale so that the fewest LLRs round to zero, because a zero LLR is
   decided as bit 0 */
#define RXA_LLR_SCALE 63

static const char *const rxa_name[4] = {"QPSK", "16QAM", "32QAM", "64QAM"};
static const int rxa_grid[4] = {MSL_GRID_QPSK, MSL_GRID_QAM16, MSL_GRID_QAM32, MSL_GRID_QAM64};
static const int rxa_bits[4] = {2, 4, 5, 6};
static const int rxa_largest[4] = {1, 3, 5, 7};
static const double rxa_start_db[4] = {5.5, 13.0, 17.5, 19.0};

/* Draw number, 0 in the regression */
static uint64_t rxa_draw;

typedef struct {
  uint64_t state;
  int spare_valid;
  double spare;
} rxa_rng_t;

static double rxa_uniform(rxa_rng_t *rng) {
  rng->state = rng->state * 6364136223846793005ULL + 1442695040888963407ULL;
  return ((rng->state >> 11) + 0.5) / 9007199254740992.0;
}

static double rxa_gauss(rxa_rng_t *rng) {
  double u1, u2;
  if (rng->spare_valid) {
    rng->spare_valid = 0;
    return rng->spare;
  }
  u1 = rxa_uniform(rng);
  u2 = rxa_uniform(rng);
  rng->spare = sqrt(-2 * log(u1)) * sin(2 * M_PI * u2);
  rng->spare_valid = 1;
  return sqrt(-2 * log(u1)) * cos(2 * M_PI * u2);
}

/* Root-raised-cosine pulse, t in symbols */
static double rxa_rrc(double t, double beta) {
  double edge = 1.0 / (4.0 * beta);
  if (fabs(t) < 1e-12) return 1.0 - beta + 4.0 * beta / M_PI;
  if (fabs(fabs(t) - edge) < 1e-9)
    return beta / sqrt(2.0) *
           ((1 + 2 / M_PI) * sin(M_PI / (4 * beta)) + (1 - 2 / M_PI) * cos(M_PI / (4 * beta)));
  return (sin(M_PI * t * (1 - beta)) + 4 * beta * t * cos(M_PI * t * (1 + beta))) /
         (M_PI * t * (1 - 16 * beta * beta * t * t));
}

/* Equalizer input at two samples per symbol: RRC-shaped symbols with a peak of one, white
   noise and one Wiener phase shared by both polarizations. The equalizer does the matched
   filtering. Symbol n peaks at sample 2n - (C - 1), so the start taps put it on lane n. */
typedef struct {
  int p;
  int fmt;
  long long symbols;
  int lead;
  signed char *coord[2][2];
  unsigned char *point[2];
  double pulse[4 * RXA_SPAN + 1];
  double noise_sigma;
  double phase_sigma;
  double phase;
  rxa_rng_t rng;
} rxa_channel_t;

static int rxa_channel_init(rxa_channel_t *ch, int p, int fmt, double esn0_db, long long symbols,
                            uint64_t seed) {
  msl_geom_t geom;
  msl_frame_seq_t seq;
  msl_channel_cfg_t defaults;
  double energy = 0, norm = 0;
  int points = msl_constellation_size(fmt), level = msl_channel_pilot_level(fmt);
  int pol, k;
  long long n;

  memset(ch, 0, sizeof(*ch));
  if (msl_geom_init(&geom, p) != 0) return -1;
  msl_channel_defaults(&defaults, p);
  msl_frame_sequences(&seq);
  ch->p = p;
  ch->fmt = fmt;
  ch->symbols = symbols;
  ch->lead = (geom.eq_taps - 1) / 2 - 1;
  ch->rng.state = seed;

  /* Draw the framed symbol streams */
  for (pol = 0; pol < 2; pol++) {
    ch->coord[pol][0] = (signed char *)malloc((size_t)symbols);
    ch->coord[pol][1] = (signed char *)malloc((size_t)symbols);
    ch->point[pol] = (unsigned char *)malloc((size_t)symbols);
    if (!ch->coord[pol][0] || !ch->coord[pol][1] || !ch->point[pol]) return -1;
  }
  for (n = 0; n < symbols; n++) {
    int position = (int)(n % MSL_SF_LEN);
    for (pol = 0; pol < 2; pol++) {
      int u, v, index = 0;
      if (position < MSL_SYNC_LEN) {
        u = level * seq.sync_re[pol][position];
        v = level * seq.sync_im[pol][position];
      } else if (position % MSL_SUB_LEN == 0) {
        u = level * seq.pilot_re[pol][position / MSL_SUB_LEN];
        v = level * seq.pilot_im[pol][position / MSL_SUB_LEN];
      } else {
        index = (int)(rxa_uniform(&ch->rng) * points);
        if (index >= points) index = points - 1;
        msl_constellation_point(fmt, index, &u, &v);
      }
      ch->coord[pol][0][n] = (signed char)u;
      ch->coord[pol][1][n] = (signed char)v;
      ch->point[pol][n] = (unsigned char)index;
    }
  }

  /* Pulse table */
  for (k = 0; k <= 4 * RXA_SPAN; k++) {
    ch->pulse[k] = rxa_rrc((k - 2 * RXA_SPAN) / 2.0, defaults.rolloff) / rxa_rrc(0, defaults.rolloff);
    norm += ch->pulse[k] * ch->pulse[k];
  }

  for (k = 0; k < points; k++) {
    int u, v;
    msl_constellation_point(fmt, k, &u, &v);
    energy += (double)rxa_grid[fmt] * rxa_grid[fmt] * (u * u + v * v) / points;
  }

  /* Es/N0 is the SNR after an ideal matched filter */
  ch->noise_sigma = sqrt(energy * norm / pow(10.0, esn0_db / 10.0) / 2.0);
  ch->phase_sigma = sqrt(2 * M_PI * RXA_LINEWIDTH_HZ / (2.0 * p * RXA_CLOCK_HZ));
  ch->phase = 2 * M_PI * rxa_uniform(&ch->rng);
  return 0;
}

static void rxa_channel_free(rxa_channel_t *ch) {
  int pol;
  for (pol = 0; pol < 2; pol++) {
    free(ch->coord[pol][0]);
    free(ch->coord[pol][1]);
    free(ch->point[pol]);
  }
}

static double rxa_symbol_part(const rxa_channel_t *ch, int pol, int part, long long n) {
  if (n < 0 || n >= ch->symbols) return 0.0;
  return (double)rxa_grid[ch->fmt] * ch->coord[pol][part][n];
}

/* Field sample m of both polarizations, in symbol LSBs */
static void rxa_channel_sample(rxa_channel_t *ch, long long m, double field[2][2]) {
  long long shifted = m + ch->lead;
  long long first = (shifted >> 1) - RXA_SPAN;
  double c, s;
  int pol, part;
  long long n;

  ch->phase += ch->phase_sigma * rxa_gauss(&ch->rng);
  c = cos(ch->phase);
  s = sin(ch->phase);
  for (pol = 0; pol < 2; pol++) {
    double value[2];
    for (part = 0; part < 2; part++) {
      double sum = ch->noise_sigma * rxa_gauss(&ch->rng);
      for (n = first; n <= first + 2 * RXA_SPAN + 1; n++) {
        long long at = shifted - 2 * n + 2 * RXA_SPAN;
        if (at >= 0 && at <= 4 * RXA_SPAN) sum += ch->pulse[at] * rxa_symbol_part(ch, pol, part, n);
      }
      value[part] = sum;
    }
    field[pol][0] = value[0] * c - value[1] * s;
    field[pol][1] = value[0] * s + value[1] * c;
  }
}

/* Nearest point on the grid of a format, the decision rule of the carrier recovery */
static void rxa_decide(int fmt, double re, double im, double *d_re, double *d_im) {
  int g = rxa_grid[fmt], m = rxa_largest[fmt];
  int n_re = 2 * (int)floor(re / (2.0 * g)) + 1, n_im = 2 * (int)floor(im / (2.0 * g)) + 1;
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
  *d_re = (double)g * n_re;
  *d_im = (double)g * n_im;
}

static int rxa_payload(int p, int tag, int lane) {
  int bidx = (tag >> MSL_TAG_BIDX_LSB) & ((1 << MSL_W_BIDX) - 1);
  return ((tag >> MSL_TAG_ALIGNED) & 1) && lane % MSL_SUB_LEN != 0 && bidx * p + lane >= MSL_SYNC_LEN;
}

typedef struct {
  long long bits;
  long long bits_fixed;
  long long errors_fixed;
  long long errors_float;
  long long mismatches;
  long long frame_differences;
} rxa_count_t;

/* Error ratio of both chains at one Es/N0 */
static int rxa_run(int p, int fmt, double esn0_db, int warmup_blocks, int superframes,
                   rxa_count_t *count) {
  msl_geom_t geom;
  msl_channel_cfg_t labels;
  rxa_channel_t ch;
  uint32_t cfg[MSL_CFG_WORDS];
  msl_equalizer_model_t *eq = msl_equalizer_create(p);
  msl_freq_model_t *freq = msl_freq_create(p);
  msl_cpr_model_t *cpr = msl_cpr_create(p);
  msl_frame_model_t *frame = msl_frame_create(p);
  msl_demap_model_t *demap = msl_demap_create(p);
  msl_equalizer_float_t *eq_float = msl_equalizer_float_create(p);
  msl_freq_float_t *freq_float = msl_freq_float_create(p);
  msl_cpr_float_t *cpr_float = msl_cpr_float_create(p);
  msl_frame_float_t *frame_float = msl_frame_float_create(p);
  msl_frame_float_t *frame_check = msl_frame_float_create(p);
  static msl_equalizer_in_t eq_in;
  static msl_equalizer_out_t eq_out;
  static msl_freq_in_t freq_in;
  static msl_freq_out_t freq_out;
  static msl_cpr_in_t cpr_in;
  static msl_cpr_out_t cpr_out;
  static msl_frame_in_t frame_in;
  static msl_frame_out_t frame_out;
  static msl_demap_in_t demap_in;
  static msl_demap_out_t demap_out;
  static msl_equalizer_fin_t feq_in;
  static msl_equalizer_fout_t feq_out;
  static double eq_ring[16][2][2 * MSL_P_MAX];
  static int tag_ring[16];
  static double err_ring[RXA_ERR_RING][2][2 * MSL_G];
  static int err_valid[RXA_ERR_RING];
  static double check_ring[8][2][2 * MSL_P_MAX];
  double fx[2 * MSL_P_MAX], fy[2 * MSL_P_MAX], cx[2 * MSL_P_MAX], cy[2 * MSL_P_MAX];
  double ox[2 * MSL_P_MAX], oy[2 * MSL_P_MAX], px[2 * MSL_P_MAX], py[2 * MSL_P_MAX], phase[2], word;
  long long warmup = warmup_blocks;
  long long blocks = warmup + (long long)superframes * (MSL_SF_LEN / p);
  int latency_fixed, err_latency, ahead;
  int bits = rxa_bits[fmt], slots, label_of[64];
  long long cycle, float_blocks = 0;
  int pol, lane, k, i;

  if (msl_geom_init(&geom, p) != 0) return -1;
  slots = geom.llr_slots;
  ahead = 4 / geom.sub_blocks;
  latency_fixed = 8 + 4 + msl_cpr_latency(p) + 5 + 10;
  err_latency = 4 + 31 + ahead;
  memset(count, 0, sizeof(*count));
  if (!eq || !freq || !cpr || !frame || !demap || !eq_float || !freq_float || !cpr_float ||
      !frame_float || !frame_check)
    return -1;
  msl_freq_float_format(freq_float, fmt);
  if (rxa_channel_init(&ch, p, fmt, esn0_db, blocks * p,
                       0x9e3779b97f4a7c15ULL ^ (rxa_draw << 40) ^ ((uint64_t)(100 * esn0_db) << 8) ^
                           ((uint64_t)fmt << 4) ^ (uint64_t)p) != 0)
    return -1;
  msl_equalizer_float_set_err_latency(eq_float, err_latency);
  memset(err_ring, 0, sizeof(err_ring));
  memset(err_valid, 0, sizeof(err_valid));

  /* Settings of the locked receiver */
  memset(cfg, 0, sizeof(cfg));
  msl_channel_defaults(&labels, p);
  msl_channel_pack_labels(&labels, cfg);
  for (k = 0; k < 64; k++) label_of[k] = labels.label[fmt][k];
  msl_cfg_set_field(cfg, MSL_CFG_FMT_LSB, 2, (uint32_t)fmt);
  msl_cfg_set_field(cfg, MSL_CFG_CPR_A_LSB, MSL_W_CPR_A, RXA_WINDOW_CODE);
  msl_cfg_set_field(cfg, MSL_CFG_EQ_MU_DD_LSB, 4, RXA_MU_DD);
  msl_cfg_set_field(cfg, MSL_CFG_FRQ_KC_LSB, 5, RXA_KC);
  msl_cfg_set_field(cfg, MSL_CFG_FRQ_KP_LSB, 5, RXA_KP);
  msl_cfg_set_field(cfg, MSL_CFG_FRQ_KI_LSB, 5, RXA_KI);
  for (k = 0; k < 4; k++)
    msl_cfg_set_field(cfg, MSL_CFG_DMP_SCALE_LSB + MSL_W_DMP_SCALE * k, MSL_W_DMP_SCALE, RXA_LLR_SCALE);

  /* Reset the fixed units for one cycle */
  memset(&eq_in, 0, sizeof(eq_in));
  memset(&freq_in, 0, sizeof(freq_in));
  memset(&cpr_in, 0, sizeof(cpr_in));
  memset(&frame_in, 0, sizeof(frame_in));
  memset(&demap_in, 0, sizeof(demap_in));
  memset(&feq_in, 0, sizeof(feq_in));
  msl_equalizer_step(eq, &eq_in, &eq_out);
  msl_freq_step(freq, &freq_in, &freq_out);
  msl_cpr_step(cpr, &cpr_in, &cpr_out);
  msl_frame_step(frame, &frame_in, &frame_out);
  msl_demap_step(demap, &demap_in, &demap_out);
  msl_equalizer_float_step(eq_float, &feq_in, &feq_out);
  eq_in.rst_n = freq_in.rst_n = cpr_in.rst_n = frame_in.rst_n = demap_in.rst_n = feq_in.rst_n = 1;
  memcpy(eq_in.reg_stg_cfg, cfg, sizeof(cfg));
  memcpy(freq_in.reg_stg_cfg, cfg, sizeof(cfg));
  memcpy(cpr_in.reg_stg_cfg, cfg, sizeof(cfg));
  memcpy(demap_in.reg_stg_cfg, cfg, sizeof(cfg));
  memcpy(feq_in.reg_stg_cfg, cfg, sizeof(cfg));
  eq_in.seq_eq_mode = feq_in.seq_eq_mode = MSL_EQ_MODE_DD;
  freq_in.seq_frq_mode = MSL_FRQ_MODE_TRACK;
  frame_in.reg_frm_loss_n = RXA_LOSS_N;
  demap_in.seq_llr_en = 1;
  demap_in.m_axis_tready = 1;

  for (cycle = 0; cycle < blocks + RXA_FLUSH_BLOCKS; cycle++) {
    int tag = 0;

    /* Make the equalizer input block of this cycle */
    if (cycle < blocks) {
      int bidx = (int)(cycle % (MSL_SF_LEN / p));
      tag = (1 << MSL_TAG_VALID) | (1 << MSL_TAG_ALIGNED) | (bidx << MSL_TAG_BIDX_LSB) |
            (bidx == 0 ? 1 << MSL_TAG_SFS : 0) | (cycle == 0 ? 1 << MSL_TAG_COMMIT : 0);
      for (k = 0; k < geom.s; k++) {
        double field[2][2];
        rxa_channel_sample(&ch, cycle * geom.s + k, field);
        for (i = 0; i < 2; i++) {
          feq_in.cdc_x[2 * k + i] = field[0][i];
          feq_in.cdc_y[2 * k + i] = field[1][i];
          eq_in.cdc_x[2 * k + i] = (int)msl_sat((int64_t)floor(field[0][i] + 0.5), MSL_W_SYM);
          eq_in.cdc_y[2 * k + i] = (int)msl_sat((int64_t)floor(field[1][i] + 0.5), MSL_W_SYM);
        }
      }
    } else {
      memset(feq_in.cdc_x, 0, sizeof(feq_in.cdc_x));
      memset(feq_in.cdc_y, 0, sizeof(feq_in.cdc_y));
      memset(eq_in.cdc_x, 0, sizeof(eq_in.cdc_x));
      memset(eq_in.cdc_y, 0, sizeof(eq_in.cdc_y));
    }
    eq_in.cdc_tag = feq_in.cdc_tag = tag;

    /* Load the start taps with the commit, as the sequencer does, so they are not scaled by a format gain */
    eq_in.seq_eq_init = feq_in.seq_eq_init = (cycle == 0);

    /* Step the fixed chain, every unit fed from the registered outputs of this cycle */
    msl_equalizer_peek(eq, 1, &eq_out);
    msl_freq_peek(freq, 1, &freq_out);
    msl_cpr_peek(cpr, 1, &cpr_out);
    msl_frame_peek(frame, 1, &frame_out);
    memcpy(eq_in.cpr_err_x, cpr_out.cpr_err_x, sizeof(eq_in.cpr_err_x));
    memcpy(eq_in.cpr_err_y, cpr_out.cpr_err_y, sizeof(eq_in.cpr_err_y));
    eq_in.cpr_err_valid = cpr_out.cpr_err_valid;
    memcpy(freq_in.eq_x, eq_out.eq_x, sizeof(freq_in.eq_x));
    memcpy(freq_in.eq_y, eq_out.eq_y, sizeof(freq_in.eq_y));
    freq_in.eq_tag = eq_out.eq_tag;
    memcpy(cpr_in.frq_x, freq_out.frq_x, sizeof(cpr_in.frq_x));
    memcpy(cpr_in.frq_y, freq_out.frq_y, sizeof(cpr_in.frq_y));
    memcpy(cpr_in.frq_ph, freq_out.frq_ph, sizeof(cpr_in.frq_ph));
    cpr_in.frq_tag = freq_out.frq_tag;
    memcpy(frame_in.cpr_x, cpr_out.cpr_x, sizeof(frame_in.cpr_x));
    memcpy(frame_in.cpr_y, cpr_out.cpr_y, sizeof(frame_in.cpr_y));
    frame_in.cpr_tag = cpr_out.cpr_tag;
    memcpy(demap_in.frm_x, frame_out.frm_x, sizeof(demap_in.frm_x));
    memcpy(demap_in.frm_y, frame_out.frm_y, sizeof(demap_in.frm_y));
    demap_in.frm_tag = frame_out.frm_tag;
    msl_equalizer_step(eq, &eq_in, &eq_out);
    msl_freq_step(freq, &freq_in, &freq_out);
    msl_cpr_step(cpr, &cpr_in, &cpr_out);
    msl_frame_step(frame, &frame_in, &frame_out);
    msl_demap_step(demap, &demap_in, &demap_out);

    /* Check the float frame twin on the fixed carrier recovery output */
    {
      double in_x[2 * MSL_P_MAX], in_y[2 * MSL_P_MAX];
      int check_tag;
      for (k = 0; k < 2 * p; k++) {
        in_x[k] = frame_in.cpr_x[k];
        in_y[k] = frame_in.cpr_y[k];
      }
      msl_frame_float_block(frame_check, frame_in.cpr_tag, in_x, in_y, check_ring[(cycle + 7) % 8][0],
                            check_ring[(cycle + 7) % 8][1], &check_tag);
      if (cycle >= 6 && ((frame_out.frm_tag >> MSL_TAG_VALID) & 1)) {
        const double *twin[2] = {check_ring[(cycle + 3) % 8][0], check_ring[(cycle + 3) % 8][1]};
        for (k = 0; k < 2 * p; k++) {
          if (fabs(twin[0][k]) < 512 && frame_out.frm_x[k] != (int)twin[0][k]) count->frame_differences++;
          if (fabs(twin[1][k]) < 512 && frame_out.frm_y[k] != (int)twin[1][k]) count->frame_differences++;
        }
      }
    }

    /* Score the fixed LLR beat against the sent labels */
    if (demap_out.m_axis_tvalid) {
      long long block = cycle - latency_fixed;
      int bidx = (int)((demap_out.m_axis_tuser[(2 * p + 2) / 32] >> ((2 * p + 2) % 32)) & 0xff);
      if (block < 0 || block >= blocks || bidx != (int)(block % (MSL_SF_LEN / p))) {
        count->mismatches++;
      } else if (block >= warmup) {
        for (lane = 0; lane < p; lane++) {
          for (pol = 0; pol < 2; pol++) {
            int slot = 2 * lane + pol;
            int payload = (demap_out.m_axis_tuser[slot / 32] >> (slot % 32)) & 1;
            long long n = block * p + lane;
            int label = label_of[ch.point[pol][n]];
            if (payload != rxa_payload(p, (bidx << MSL_TAG_BIDX_LSB) | (1 << MSL_TAG_ALIGNED), lane))
              count->mismatches++;
            if (!payload) continue;
            count->bits_fixed += bits;
            for (i = 0; i < bits; i++) {
              int at = (slot * slots + i) * MSL_W_LLR;
              int llr = (int)((demap_out.m_axis_tdata[at / 32] >> (at % 32)) & 0xf);
              int decided = (llr >> 3) & 1;
              if (decided != ((label >> i) & 1)) count->errors_fixed++;
            }
          }
        }
      }
    }

    /* Step the float equalizer with the error due in this cycle */
    {
      int due = (int)(cycle % RXA_ERR_RING);
      memcpy(feq_in.cpr_err_x, err_ring[due][0], sizeof(feq_in.cpr_err_x));
      memcpy(feq_in.cpr_err_y, err_ring[due][1], sizeof(feq_in.cpr_err_y));
      feq_in.cpr_err_valid = err_valid[due];
      err_valid[due] = 0;
    }
    msl_equalizer_float_step(eq_float, &feq_in, &feq_out);

    /* Run the float symbol chain on the block that left the equalizer */
    memcpy(eq_ring[cycle % 16][0], feq_out.eq_x, sizeof(eq_ring[0][0]));
    memcpy(eq_ring[cycle % 16][1], feq_out.eq_y, sizeof(eq_ring[0][1]));
    tag_ring[cycle % 16] = feq_out.eq_tag;
    msl_freq_float_block(freq_float, MSL_FRQ_MODE_TRACK, RXA_KC, RXA_KP, RXA_KI,
                         (feq_out.eq_tag >> MSL_TAG_VALID) & 1, (feq_out.eq_tag >> MSL_TAG_ALIGNED) & 1,
                         feq_out.eq_x, feq_out.eq_y, fx, fy, &word);
    if (msl_cpr_float_block(cpr_float, fmt, RXA_WINDOW_CODE + 1, (feq_out.eq_tag >> MSL_TAG_VALID) & 1,
                            0, fx, fy, cx, cy, phase)) {
      long long left = cycle - msl_cpr_float_delay(cpr_float);
      int slot = (int)(left % 16), out_tag, due;
      const double *eq_sym[2] = {eq_ring[slot][0], eq_ring[slot][1]};
      const double *cpr_sym[2] = {px, py};

      /* Decide the PCPE-stage output for the equalizer, as the unit does */
      msl_cpr_float_pcpe(cpr_float, px, py);

      /* Rotate the decision error back into the equalizer frame. The twins do not show their
         phases per lane, so the rotation is taken as the ratio of equalizer output to carrier
         recovery output, which is exact in floating point. */
      due = (int)((left + err_latency) % RXA_ERR_RING);
      err_valid[due] = (tag_ring[slot] >> MSL_TAG_VALID) & 1;
      for (pol = 0; pol < 2; pol++) {
        for (lane = 0; lane < MSL_G; lane++) {
          double yr = cpr_sym[pol][2 * lane], yi = cpr_sym[pol][2 * lane + 1];
          double er = eq_sym[pol][2 * lane], ei = eq_sym[pol][2 * lane + 1];
          double dr, di, power = yr * yr + yi * yi, rr, ri;
          rxa_decide(fmt, yr, yi, &dr, &di);
          rr = power > 0 ? (er * yr + ei * yi) / power : 1.0;
          ri = power > 0 ? (ei * yr - er * yi) / power : 0.0;
          err_ring[due][pol][2 * lane] = er - (dr * rr - di * ri);
          err_ring[due][pol][2 * lane + 1] = ei - (dr * ri + di * rr);
        }
      }

      /* Correct slips and score the hard decisions of the max-log LLRs */
      if (msl_frame_float_block(frame_float, tag_ring[slot], cx, cy, ox, oy, &out_tag)) {
        long long block = left - 8 - 1;
        if ((out_tag >> MSL_TAG_VALID) & 1) {
          if (block < 0 || block >= blocks ||
              ((out_tag >> MSL_TAG_BIDX_LSB) & 0xff) != (int)(block % (MSL_SF_LEN / p))) {
            count->mismatches++;
          } else if (block >= warmup) {
            float_blocks++;
            for (lane = 0; lane < p; lane++) {
              if (!rxa_payload(p, out_tag, lane)) continue;
              for (pol = 0; pol < 2; pol++) {
                const double *bus = pol ? oy : ox;
                double llr[6];
                int label = label_of[ch.point[pol][block * p + lane]];
                msl_demap_float_symbol(fmt, label_of, bus[2 * lane], bus[2 * lane + 1], 1.0, llr);
                for (i = 0; i < bits; i++)
                  if ((llr[i] < 0) != ((label >> i) & 1)) count->errors_float++;
                count->bits += bits;
              }
            }
          }
        }
      }
    }
  }

  /* Both chains must have scored the same blocks */
  if (float_blocks != blocks - warmup || count->bits_fixed != count->bits) count->mismatches++;
  count->mismatches += count->frame_differences;

  rxa_channel_free(&ch);
  msl_equalizer_destroy(eq);
  msl_freq_destroy(freq);
  msl_cpr_destroy(cpr);
  msl_frame_destroy(frame);
  msl_demap_destroy(demap);
  msl_equalizer_float_destroy(eq_float);
  msl_freq_float_destroy(freq_float);
  msl_cpr_float_destroy(cpr_float);
  msl_frame_float_destroy(frame_float);
  msl_frame_float_destroy(frame_check);
  return 0;
}

/* Es/N0 where a falling BER curve first crosses the target, log-linear between points */
static double rxa_crossing(const double *snr, const double *ber, int count) {
  int k;
  for (k = 1; k < count; k++) {
    if (ber[k - 1] >= RXA_TARGET_BER && ber[k] < RXA_TARGET_BER && ber[k] > 0) {
      double t = (log10(ber[k - 1]) - log10(RXA_TARGET_BER)) / (log10(ber[k - 1]) - log10(ber[k]));
      return snr[k - 1] + t * (snr[k] - snr[k - 1]);
    }
  }
  return NAN;
}

/* Wilson score interval of an error count */
static void rxa_wilson(long long errors, long long bits, double *low, double *high) {
  double n = (double)bits, phat = n > 0 ? errors / n : 0, z2 = RXA_Z95 * RXA_Z95;
  double centre = (phat + z2 / (2 * n)) / (1 + z2 / n);
  double half = RXA_Z95 * sqrt(phat * (1 - phat) / n + z2 / (4 * n * n)) / (1 + z2 / n);
  *low = centre - half;
  *high = centre + half;
}

#ifdef __cplusplus
extern "C" {
#endif

/* Returns the number of formats whose penalty is over the limit or could not be measured */
int msl_rx_accuracy_test(int p, int warmup_blocks, int superframes) {
  int formats = p == 64 ? 3 : 4;
  int fmt, k, failures = 0;
  printf("whole-receiver accuracy, P = %d, A = %d, %g Hz linewidth, %d blocks to converge, "
         "%d superframes measured per point\n",
         p, 32 * (RXA_WINDOW_CODE + 1), RXA_LINEWIDTH_HZ, warmup_blocks, superframes);
  fflush(stdout);
  for (fmt = 0; fmt < formats; fmt++) {
    double snr[RXA_POINTS], ber_fixed[RXA_POINTS], ber_float[RXA_POINTS];
    double fixed_low[RXA_POINTS], fixed_high[RXA_POINTS], float_low[RXA_POINTS], float_high[RXA_POINTS];
    double at_fixed, at_float, penalty, worst, best;
    long long bits_at_target = 0;
    int broken = 0;
    for (k = 0; k < RXA_POINTS; k++) {
      rxa_count_t count;
      snr[k] = rxa_start_db[fmt] + RXA_STEP_DB * k;
      if (rxa_run(p, fmt, snr[k], warmup_blocks, superframes, &count) != 0 || count.bits == 0 ||
          count.mismatches) {
        printf("  %s Es/N0 %.2f dB: chain broken (%lld block or mask mismatches)\n", rxa_name[fmt],
               snr[k], count.mismatches);
        broken = 1;
        break;
      }
      ber_fixed[k] = (double)count.errors_fixed / count.bits;
      ber_float[k] = (double)count.errors_float / count.bits;
      rxa_wilson(count.errors_fixed, count.bits, &fixed_low[k], &fixed_high[k]);
      rxa_wilson(count.errors_float, count.bits, &float_low[k], &float_high[k]);
      if (bits_at_target == 0 && ber_float[k] < RXA_TARGET_BER) bits_at_target = count.bits;
      printf("point P=%d format=%s esn0=%.2f bits=%lld fixed=%lld float=%lld\n", p, rxa_name[fmt],
             snr[k], count.bits, count.errors_fixed, count.errors_float);
      fflush(stdout);
    }
    if (broken) {
      failures++;
      continue;
    }
    at_fixed = rxa_crossing(snr, ber_fixed, RXA_POINTS);
    at_float = rxa_crossing(snr, ber_float, RXA_POINTS);
    penalty = at_fixed - at_float;

    /* Interval of the penalty from the 95% bounds of both curves, taken as independent */
    worst = rxa_crossing(snr, fixed_high, RXA_POINTS) - rxa_crossing(snr, float_low, RXA_POINTS);
    best = rxa_crossing(snr, fixed_low, RXA_POINTS) - rxa_crossing(snr, float_high, RXA_POINTS);
    printf("result P=%d format=%s fixed=%.3f float=%.3f penalty=%.3f low=%.3f high=%.3f bits=%lld %s\n",
           p, rxa_name[fmt], at_fixed, at_float, penalty, best, worst, bits_at_target,
           isnan(penalty) ? "UNMEASURED" : (penalty > RXA_MAX_PENALTY_DB ? "FAIL" : "pass"));
    fflush(stdout);
    if (isnan(penalty) || penalty > RXA_MAX_PENALTY_DB) failures++;
  }
  return failures;
}

#ifdef __cplusplus
}
#endif

#ifdef MSL_ACCURACY_MAIN
int main(int argc, char **argv) {
  int p = argc > 1 ? atoi(argv[1]) : 128;
  int superframes = argc > 2 ? atoi(argv[2]) : 40;
  int warmup_blocks = argc > 3 ? atoi(argv[3]) : 8192;
  int failures;
  rxa_draw = argc > 4 ? (uint64_t)atoi(argv[4]) : 0;
  if ((p != 128 && p != 64) || superframes < 1 || warmup_blocks < 0) {
    printf("TEST FAILED: usage rx_accuracy <128|64> <superframes> <warm-up blocks> <draw>\n");
    return 1;
  }
  printf("channel draw %llu\n", (unsigned long long)rxa_draw);
  failures = msl_rx_accuracy_test(p, warmup_blocks, superframes);
  printf("%s: %d formats over the limit or unmeasured\n", failures ? "TEST FAILED" : "TEST PASSED",
         failures);
  return failures ? 1 : 0;
}
#endif
