/* Frequency offset model */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"
#include "msl_model_dpi.h"

#define FRQ_LATENCY 4
#define FRQ_COARSE_DELAY 15
#define FRQ_TRACK_DELAY 15
#define FRQ_CORDIC_DELAY 16
#define FRQ_CORDIC_ITERATIONS 14
#define FRQ_PHASE_BITS 24
#define FRQ_WORD_MAX ((1 << 21) - 1)
#define FRQ_WORD_MIN (-(1 << 21))
#define FRQ_PULL_UPDATES 8
#define FRQ_DRIFT_FRACTION 8
#define FRQ_DRIFT_MAX ((1 << 19) - 1)
#define FRQ_DRIFT_MIN (-(1 << 19))
#define FRQ_DRIFT_SHIFT_MAX 31
#define FRQ_STRONG_BIT 10
#define FRQ_KC_MAX 10
#define FRQ_COARSE_GROUP 16
#define FRQ_COARSE_BASE_MAX 32
#define FRQ_COARSE_LAG_B 4
#define FRQ_COARSE_BLANK 32
#define FRQ_ENTRY_BLANK 16
#define FRQ_PULL_BOUND 32768

/* Stages of the coarse estimate, by growing lag */
enum { FRQ_STAGE_A, FRQ_STAGE_B, FRQ_STAGE_C };

typedef struct {
  int64_t x;
  int64_t y;
  int contribute;
  int saturated;
} frq_sum_t;

/* Ring windows of the coarse estimator, as multiples of 1/32 of the measured symbol power. A
   zero edge is no bound. The dense formats keep only the rings whose points lie on the
   diagonals, so that every kept fourth power points one way. */
typedef struct {
  int low;
  int high;
  int shift;
} frq_ring_t;

#define FRQ_RINGS 3
#define FRQ_LEVEL_BLOCKS 16
#define FRQ_LEVEL_DELAY 8
#define FRQ_EDGE_SHIFT 14
static const frq_ring_t frq_rings[4][FRQ_RINGS] = {
    {{0, 0, 14}, {-1, 0, 14}, {-1, 0, 14}},
    {{0, 13, 8}, {44, 0, 14}, {-1, 0, 14}},
    {{0, 6, 7}, {26, 32, 12}, {-1, 0, 14}},
    {{0, 3, 8}, {12, 15, 12}, {69, 0, 15}},
};

typedef struct {
  int used[FRQ_RINGS];
  int64_t low[FRQ_RINGS];
  int64_t high[FRQ_RINGS];
  int shift[FRQ_RINGS];
} frq_windows_t;

typedef struct {
  int valid;
  int mode;
  int angle;
  int tainted;
  int stage;
} frq_result_t;


struct msl_freq_model {
  msl_geom_t geom;
  uint32_t theta;
  int word;
  int word_applied;
  int word_integral;
  int drift;
  int step_valid;
  int step_tainted;
  int step_pulling;
  int step;
  int drift_step;
  int track_updates;
  int mode;
  int mode_prev;
  int64_t acc_x;
  int64_t acc_y;
  int count;
  int tainted;
  int blank;
  int stage;
  int kc;
  int kc_change;
  int kp;
  int ki;
  int fmt;
  int prev_out_pilot[2][2];
  int prev_out_ok;
  int64_t level;
  int64_t level_acc;
  int level_count;
  int64_t power_line[FRQ_LEVEL_DELAY];
  int power_valid[FRQ_LEVEL_DELAY];
  frq_sum_t coarse_line[FRQ_COARSE_DELAY];
  frq_sum_t track_line[FRQ_TRACK_DELAY];
  frq_result_t cordic_line[FRQ_CORDIC_DELAY];
  long long cycle;
  msl_freq_out_t queue[FRQ_LATENCY - 1];
  int queue_pos;
  msl_freq_out_t out;
};

static const int cordic_atan[16] = {32768, 19344, 10221, 5188, 2604, 1303, 652, 326,
                                    163,   81,    41,    20,   10,   5,    3,   1};

static int64_t wrap_bits(int64_t value, int bits) { return msl_wrap(value, bits); }

/* A sum is strong when its one's-complement magnitude reaches bit FRQ_STRONG_BIT. A weaker sum
   gives no result, because the CORDIC angle of a zero or tiny sum is far from the truth. */
static int sum_strong(int64_t x, int64_t y) {
  uint64_t ones = (uint64_t)(x ^ (x >> 63)) | (uint64_t)(y ^ (y >> 63));
  return (ones >> FRQ_STRONG_BIT) != 0;
}

int msl_cordic_angle(int64_t x, int64_t y, int iterations) {
  uint64_t ones = (uint64_t)(x ^ (x >> 63)) | (uint64_t)(y ^ (y >> 63));
  int top = -1;
  int shift, i;
  int64_t z;

  /* Normalize to 18 bits */
  while (top < 63 && (ones >> (top + 1)) != 0) top++;
  shift = top - 16 > 0 ? top - 16 : 0;
  x >>= shift;
  y >>= shift;

  /* Pre-rotate into the right half plane */
  if (x < 0) {
    x = -x - 1;
    y = -y - 1;
    z = 1 << 17;
  } else {
    z = 0;
  }

  /* Vectoring iterations */
  for (i = 0; i < iterations; i++) {
    int64_t next_x, next_y;
    if (y >= 0) {
      next_x = x + (y >> i);
      next_y = y - (x >> i);
      z += cordic_atan[i];
    } else {
      next_x = x - (y >> i);
      next_y = y + (x >> i);
      z -= cordic_atan[i];
    }
    x = wrap_bits(next_x, 20);
    y = wrap_bits(next_y, 20);
    z = wrap_bits(z, 18);
  }
  return (int)z;
}

void msl_sine_point(int a, int *cos_value, int *sin_value) {
  double angle = 2.0 * 3.14159265358979323846 * ((a & 1023) + 0.5) / 1024.0;
  *cos_value = (int)lround(16384.0 * cos(angle));
  *sin_value = (int)lround(16384.0 * sin(angle));
}

static int sat_bits(int64_t value, int bits) { return (int)msl_sat(value, bits); }

/* Windows of a format at a measured level, with edges (m level) >> 14 */
static void ring_windows(int fmt, int64_t level, frq_windows_t *windows) {
  int ring;
  for (ring = 0; ring < FRQ_RINGS; ring++) {
    const frq_ring_t *row = &frq_rings[fmt & 3][ring];
    windows->used[ring] = row->low >= 0;
    windows->low[ring] = ((int64_t)row->low * level) >> FRQ_EDGE_SHIFT;
    windows->high[ring] = row->high ? ((int64_t)row->high * level) >> FRQ_EDGE_SHIFT : INT64_MAX;
    windows->shift[ring] = row->shift;
  }
}

/* Fourth power of a 10-bit symbol in 16-bit steps, each rounded half up. The last step is scaled
   by the ring of the symbol, and a symbol outside every ring window gives zero. */
static void fourth_power(int u, int v, const frq_windows_t *windows, int *qr, int *qi) {
  int a = sat_bits(((int64_t)u * u - (int64_t)v * v + 4) >> 3, 16);
  int b = sat_bits(((int64_t)u * v + 2) >> 2, 16);
  int64_t r2 = (int64_t)u * u + (int64_t)v * v;
  int ring;

  *qr = 0;
  *qi = 0;
  for (ring = 0; ring < FRQ_RINGS; ring++) {
    int n = windows->shift[ring];
    if (!windows->used[ring] || r2 < windows->low[ring] || r2 >= windows->high[ring]) continue;
    *qr = sat_bits(((int64_t)a * a - (int64_t)b * b + (1 << (n - 1))) >> n, 16);
    *qi = sat_bits(((int64_t)a * b + (1 << (n - 2))) >> (n - 1), 16);
    return;
  }
}

/* Differential product of a later and an earlier symbol, added to a sum */
static void add_pair(int u1, int v1, int u0, int v0, const frq_windows_t *windows, int64_t *sum_x,
                     int64_t *sum_y) {
  int qr1, qi1, qr0, qi0;
  fourth_power(u1, v1, windows, &qr1, &qi1);
  fourth_power(u0, v0, windows, &qr0, &qi0);
  *sum_x += ((int64_t)qr1 * qr0 + (int64_t)qi1 * qi0 + (1 << 12)) >> 13;
  *sum_y += ((int64_t)qi1 * qr0 - (int64_t)qr1 * qi0 + (1 << 12)) >> 13;
}

/* Lane of the second coarse group, which also is the lag of the last stage */
static int coarse_base(int p) { return p / 2 < FRQ_COARSE_BASE_MAX ? p / 2 : FRQ_COARSE_BASE_MAX; }

/* Coarse block sum of one derotated block over the pairs of a stage, within the lane groups at 0
   and G or between them */
static void coarse_sum(const msl_freq_out_t *block, int p, int stage, const frq_windows_t *windows,
                       int64_t *sum_x, int64_t *sum_y) {
  int half = coarse_base(p), pol, group, k;
  for (pol = 0; pol < 2; pol++) {
    const int *bus = pol ? block->frq_y : block->frq_x;
    if (stage == FRQ_STAGE_C) {
      for (k = 0; k < FRQ_COARSE_GROUP; k++)
        add_pair(bus[2 * (half + k)], bus[2 * (half + k) + 1], bus[2 * k], bus[2 * k + 1], windows,
                 sum_x, sum_y);
      continue;
    }
    for (group = 0; group < 2; group++) {
      int base = group * half, lag = stage == FRQ_STAGE_A ? 1 : FRQ_COARSE_LAG_B;
      for (k = lag; k < FRQ_COARSE_GROUP; k++)
        add_pair(bus[2 * (base + k)], bus[2 * (base + k) + 1], bus[2 * (base + k - lag)],
                 bus[2 * (base + k - lag) + 1], windows, sum_x, sum_y);
    }
  }
}

/* Word step of a coarse result, 16 psi over the lag of the stage */
static int64_t coarse_step(int angle, int stage, int p) {
  int shift = 0;
  if (stage == FRQ_STAGE_A) return 16 * (int64_t)angle;
  if (stage == FRQ_STAGE_B) return 4 * (int64_t)angle;
  while ((1 << (shift + 4)) < coarse_base(p)) shift++;
  return (int64_t)angle >> shift;
}

msl_freq_model_t *msl_freq_create(int p) {
  msl_freq_model_t *model = (msl_freq_model_t *)calloc(1, sizeof(*model));
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  return model;
}

void msl_freq_destroy(msl_freq_model_t *model) { free(model); }

static void freq_reset(msl_freq_model_t *model) {
  msl_geom_t geom = model->geom;
  memset(model, 0, sizeof(*model));
  model->geom = geom;
  model->kc = MSL_CFG_FRQ_KC_RESET;
  model->kp = MSL_CFG_FRQ_KP_RESET;
  model->ki = MSL_CFG_FRQ_KI_RESET;
}

void msl_freq_peek(const msl_freq_model_t *model, int rst_n, msl_freq_out_t *out) {
  if (!rst_n) {
    memset(out, 0, sizeof(*out));
    return;
  }
  *out = model->out;
  out->frq_est = (uint32_t)model->word;
}

static int clamp_word(int64_t value) {
  if (value > FRQ_WORD_MAX) return FRQ_WORD_MAX;
  if (value < FRQ_WORD_MIN) return FRQ_WORD_MIN;
  return (int)value;
}

static int clamp_drift(int64_t value) {
  if (value > FRQ_DRIFT_MAX) return FRQ_DRIFT_MAX;
  if (value < FRQ_DRIFT_MIN) return FRQ_DRIFT_MIN;
  return (int)value;
}

/* Rescale the drift word to a new window length, saturating a left shift and truncating a right
   shift */
static int rescale_drift(int drift, int change) {
  if (change < 0) return drift >> -change;
  return clamp_drift((int64_t)drift * ((int64_t)1 << change));
}

/* Clip a residual to a bound */
static int clip_residual(int r, int bound) {
  if (r > bound - 1) return bound - 1;
  if (r < -bound) return -bound;
  return r;
}

void msl_freq_step(msl_freq_model_t *model, const msl_freq_in_t *in, msl_freq_out_t *out) {
  int p = model->geom.p;
  int subs = model->geom.sub_blocks;
  msl_freq_out_t res;
  frq_sum_t coarse, track, entering;
  frq_result_t result;
  int lane, pol, j;
  int valid = (in->eq_tag >> MSL_TAG_VALID) & 1;
  int aligned = (in->eq_tag >> MSL_TAG_ALIGNED) & 1;
  int slot_coarse, slot_track, slot_cordic, slot_level;
  frq_windows_t coarse_windows, pilot_windows;
  int64_t power;
  int word_next, integral_next, updates_next, drift_next, stage_next;
  int step_valid_next, step_next, drift_step_next, step_tainted_next, step_pulling_next;
  int entry;

  msl_freq_peek(model, in->rst_n, out);
  if (!in->rst_n) {
    freq_reset(model);
    return;
  }

  /* Derotate the input block */
  memset(&res, 0, sizeof(res));
  res.frq_tag = in->eq_tag;
  for (lane = 0; lane < p; lane++) {
    uint32_t phase24 =
        (uint32_t)(model->theta + (uint32_t)((int64_t)lane * model->word_applied)) & 0xffffff;
    int phase = (int)(phase24 >> 8);
    int c, s;
    msl_sine_point(phase >> 6, &c, &s);
    if (lane < MSL_G) res.frq_ph[lane] = phase;
    for (pol = 0; pol < 2; pol++) {
      const int *bus = pol ? in->eq_y : in->eq_x;
      int *dst = pol ? res.frq_y : res.frq_x;
      int u = bus[2 * lane], v = bus[2 * lane + 1];
      dst[2 * lane] = sat_bits(((int64_t)u * c + (int64_t)v * s + 8192) >> 14, 10);
      dst[2 * lane + 1] = sat_bits(((int64_t)v * c - (int64_t)u * s + 8192) >> 14, 10);
    }
  }

  /* Add the power of the block eight back, as the unit does in this cycle */
  slot_level = (int)(model->cycle % FRQ_LEVEL_DELAY);
  if (model->power_valid[slot_level]) {
    model->level_acc += model->power_line[slot_level];
    if (++model->level_count == FRQ_LEVEL_BLOCKS) {
      model->level = model->level_acc;
      model->level_acc = 0;
      model->level_count = 0;
    }
  }
  ring_windows(model->fmt, model->level, &coarse_windows);
  ring_windows(MSL_FMT_QPSK, 0, &pilot_windows);

  /* Coarse sum over the stage pairs of the derotated block, and the power of the input */
  memset(&coarse, 0, sizeof(coarse));
  coarse_sum(&res, p, model->stage, &coarse_windows, &coarse.x, &coarse.y);
  power = 0;
  for (pol = 0; pol < 2; pol++) {
    const int *bus = pol ? in->eq_y : in->eq_x;
    for (lane = 0; lane < 16; lane++)
      power += (int64_t)bus[2 * lane] * bus[2 * lane] + (int64_t)bus[2 * lane + 1] * bus[2 * lane + 1];
  }
  coarse.contribute = valid;
  coarse.saturated = in->ing_sat_eq != 0;
  model->power_line[slot_level] = power;
  model->power_valid[slot_level] = valid;

  /* Tracking block sum over pilot pairs, within the block unless it holds one pilot */
  memset(&track, 0, sizeof(track));
  for (pol = 0; pol < 2; pol++) {
    const int *bus = pol ? res.frq_y : res.frq_x;
    if (subs == 1 && model->prev_out_ok)
      add_pair(bus[0], bus[1], model->prev_out_pilot[pol][0], model->prev_out_pilot[pol][1],
               &pilot_windows, &track.x, &track.y);
    for (j = 1; j < subs; j++) {
      int l1 = MSL_SUB_LEN * j, l0 = MSL_SUB_LEN * (j - 1);
      add_pair(bus[2 * l1], bus[2 * l1 + 1], bus[2 * l0], bus[2 * l0 + 1], &pilot_windows,
               &track.x, &track.y);
    }
    model->prev_out_pilot[pol][0] = bus[2 * MSL_SUB_LEN * (subs - 1)];
    model->prev_out_pilot[pol][1] = bus[2 * MSL_SUB_LEN * (subs - 1) + 1];
  }
  track.contribute = valid && aligned;
  track.saturated = in->ing_sat_eq != 0;
  model->prev_out_ok = valid && aligned;

  /* Accumulate the sum of the mode in force */
  slot_coarse = (int)(model->cycle % FRQ_COARSE_DELAY);
  slot_track = (int)(model->cycle % FRQ_TRACK_DELAY);
  slot_cordic = (int)(model->cycle % FRQ_CORDIC_DELAY);
  memset(&entering, 0, sizeof(entering));
  if (model->mode == MSL_FRQ_MODE_COARSE) entering = model->coarse_line[slot_coarse];
  if (model->mode == MSL_FRQ_MODE_TRACK) entering = model->track_line[slot_track];
  model->coarse_line[slot_coarse] = coarse;
  model->track_line[slot_track] = track;

  result = model->cordic_line[slot_cordic];
  memset(&model->cordic_line[slot_cordic], 0, sizeof(frq_result_t));
  entry = model->mode == MSL_FRQ_MODE_COARSE && model->mode_prev != MSL_FRQ_MODE_COARSE;
  if ((model->mode != MSL_FRQ_MODE_COARSE && model->mode != MSL_FRQ_MODE_TRACK) ||
      model->mode != model->mode_prev) {
    model->acc_x = 0;
    model->acc_y = 0;
    model->count = 0;
    model->tainted = 0;
    model->blank = entry ? FRQ_ENTRY_BLANK : 0;
  } else if (model->blank) {
    model->blank--;
  } else if (entering.contribute) {
    int blocks = 1 << (model->kc < 10 ? model->kc : 10);
    model->acc_x += entering.x;
    model->acc_y += entering.y;
    model->count++;
    model->tainted |= entering.saturated;
    if (model->count >= blocks) {
      frq_result_t *slot = &model->cordic_line[slot_cordic];
      slot->valid = sum_strong(model->acc_x, model->acc_y);
      slot->mode = model->mode;
      slot->angle = msl_cordic_angle(model->acc_x, model->acc_y, FRQ_CORDIC_ITERATIONS);
      slot->tainted = model->tainted;
      slot->stage = model->stage;
      model->acc_x = 0;
      model->acc_y = 0;
      model->count = 0;
      model->tainted = 0;
      if (model->mode == MSL_FRQ_MODE_COARSE) model->blank = FRQ_COARSE_BLANK;
    }
  }

  /* Loop update, pull-in gain for the first updates of TRACK. A TRACK result is turned into its
     steps in the cycle it is taken and added to the loop one cycle later. */
  word_next = model->word;
  integral_next = model->word_integral;
  drift_next = model->drift;
  step_valid_next = 0;
  step_tainted_next = 0;
  step_pulling_next = 0;
  step_next = 0;
  drift_step_next = 0;
  updates_next = model->mode == MSL_FRQ_MODE_TRACK ? model->track_updates : 0;
  stage_next = model->mode == MSL_FRQ_MODE_COARSE ? model->stage : FRQ_STAGE_A;
  if (model->mode == MSL_FRQ_MODE_TRACK) {
    word_next = model->word_integral;
    if (model->step_valid) {
      integral_next = clamp_word((int64_t)model->word_integral + model->step +
                                 (model->drift >> FRQ_DRIFT_FRACTION));
      drift_next = clamp_drift((int64_t)model->drift + model->drift_step);
    }
  }
  /* Clear the words on entry into COARSE. The entry clear wins over a COARSE result that is
     ready in the same cycle, and that result is dropped with S left at A. */
  if (entry) {
    word_next = 0;
    integral_next = 0;
    drift_next = 0;
  }

  /* Drop a COARSE result whose stage has changed since its sum was passed */
  if (result.valid && result.mode == MSL_FRQ_MODE_COARSE &&
      (entry || result.stage != model->stage))
    result.valid = 0;

  /* A tainted TRACK window is clipped to the QPSK bound in the pull-in */
  if (result.valid && result.mode == model->mode) {
    if (result.mode == MSL_FRQ_MODE_COARSE) {
      word_next = clamp_word((int64_t)model->word + coarse_step(result.angle, model->stage, p));
      integral_next = word_next;
      drift_next = 0;
      if (stage_next < FRQ_STAGE_C) stage_next++;
    } else {
      int r = result.angle >> 1;
      int pulling = model->track_updates < FRQ_PULL_UPDATES;
      int drift_shift = 2 * model->ki + 2;
      if (drift_shift > FRQ_DRIFT_SHIFT_MAX) drift_shift = FRQ_DRIFT_SHIFT_MAX;
      if (!pulling)
        r = clip_residual(r, 1 << (15 - model->fmt));
      else if (result.tainted)
        r = clip_residual(r, FRQ_PULL_BOUND);
      step_valid_next = 1;
      step_tainted_next = result.tainted;
      step_pulling_next = pulling;
      step_next = r >> (pulling ? model->kp : model->ki);
      drift_step_next = pulling ? 0 : (int)(((int64_t)r * (1 << FRQ_DRIFT_FRACTION)) >> drift_shift);
      if (updates_next < FRQ_PULL_UPDATES) updates_next++;
    }
  }

  /* Rescale the drift word after its update when a new KC takes effect */
  drift_next = rescale_drift(drift_next, model->kc_change);
  model->kc_change = 0;

  /* Advance the NCO with the word of the previous cycle */
  model->theta = (model->theta + (uint32_t)((int64_t)p * model->word_applied)) & 0xffffff;
  model->word_applied = model->word;
  model->word = word_next;
  model->word_integral = integral_next;
  model->drift = drift_next;
  model->step_valid = step_valid_next;
  model->step_tainted = step_tainted_next;
  model->step_pulling = step_pulling_next;
  model->step = step_next;
  model->drift_step = drift_step_next;
  model->track_updates = updates_next;
  model->stage = stage_next;

  /* Register the mode and the gains */
  model->mode_prev = model->mode;
  model->mode = (in->seq_frq_mode == MSL_FRQ_MODE_COARSE || in->seq_frq_mode == MSL_FRQ_MODE_TRACK)
                    ? in->seq_frq_mode
                    : MSL_FRQ_MODE_HOLD;
  if ((in->eq_tag >> MSL_TAG_COMMIT) & 1) {
    int kc_old = model->kc < FRQ_KC_MAX ? model->kc : FRQ_KC_MAX;
    int kc_new;
    model->kc = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FRQ_KC_LSB, MSL_W_GAIN);
    kc_new = model->kc < FRQ_KC_MAX ? model->kc : FRQ_KC_MAX;
    model->kc_change = kc_new - kc_old;
    model->kp = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FRQ_KP_LSB, MSL_W_GAIN);
    model->ki = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FRQ_KI_LSB, MSL_W_GAIN);
    model->fmt = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FMT_LSB, 2);
  }

  /* Output pipeline */
  model->out = model->queue[model->queue_pos];
  model->queue[model->queue_pos] = res;
  model->queue_pos = (model->queue_pos + 1) % (FRQ_LATENCY - 1);
  model->cycle++;
}

/* Loop state after the last step: mode, count of TRACK results, drift word, whether a TRACK
   step is pending, comes from a tainted window and was taken in the pull-in, the word, and the
   gains and format in use */
int msl_freq_loop_state(const msl_freq_model_t *model, int *values) {
  values[0] = model->mode;
  values[1] = model->track_updates;
  values[2] = model->drift;
  values[3] = model->step_valid;
  values[4] = model->step_tainted;
  values[5] = model->word;
  values[6] = model->step_pulling;
  values[7] = model->kp;
  values[8] = model->ki;
  values[9] = model->fmt;
  return 10;
}

/* DPI */
#ifdef __cplusplus
extern "C" {
#endif

void *msl_freq_model_new(int p) { return msl_freq_create(p); }

void msl_freq_model_step(void *handle, int rst_n, const svOpenArrayHandle eq_x,
                         const svOpenArrayHandle eq_y, int eq_tag, int ing_sat_eq,
                         const svBitVecVal *reg_stg_cfg,
                         int seq_frq_mode, const svOpenArrayHandle frq_x,
                         const svOpenArrayHandle frq_y, int *frq_tag,
                         const svOpenArrayHandle frq_ph, int *frq_est) {
  msl_freq_model_t *model = (msl_freq_model_t *)handle;
  msl_freq_in_t in;
  msl_freq_out_t out;
  int p = model->geom.p;

  in.rst_n = rst_n;
  msl_dpi_get_ints(eq_x, in.eq_x, 2 * p);
  msl_dpi_get_ints(eq_y, in.eq_y, 2 * p);
  in.eq_tag = eq_tag;
  in.ing_sat_eq = ing_sat_eq;
  msl_dpi_get_cfg(reg_stg_cfg, in.reg_stg_cfg);
  in.seq_frq_mode = seq_frq_mode;
  msl_freq_step(model, &in, &out);
  msl_dpi_put_ints(frq_x, out.frq_x, 2 * p);
  msl_dpi_put_ints(frq_y, out.frq_y, 2 * p);
  *frq_tag = out.frq_tag;
  msl_dpi_put_ints(frq_ph, out.frq_ph, MSL_G);
  *frq_est = (int)out.frq_est;
}

#ifdef __cplusplus
}
#endif
