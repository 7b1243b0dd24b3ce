/* Top-level testbench helpers */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "msl_model.h"
#include "msl_model_dpi.h"
#include "msl_regs.h"
#include "msl_channel.h"

#define TB_SF_RING 8
#define TB_SKIPS 8

/* One accepted beat kept until its superframe is paired */
typedef struct {
  long long cycle;
  long long rx_sf;
  int held;
  uint32_t tdata[MSL_TDATA_WORDS_MAX];
  uint32_t tuser[MSL_TUSER_WORDS_MAX];
} tb_beat_t;

/* Transmitted labels per superframe position, ring of superframes */
typedef struct {
  int label[TB_SF_RING][MSL_SF_LEN][2];
  int payload[TB_SF_RING][MSL_SF_LEN];
  long long cycle[TB_SF_RING][MSL_SF_LEN];
  int lane[TB_SF_RING][MSL_SF_LEN];
  long long sf;
  int last_pos;

  /* Delay ahead of the equalizer in samples: ingest, NCO and bank */
  int delay_samples;
} tb_tx_t;

typedef struct {
  int p;
  int llr_slots;
  int blocks_per_sf;

  /* Sent record, own or shared with another counter */
  tb_tx_t *tx;

  /* Receive side */
  long long rx_sf;
  int rx_last_bidx;
  long long sf_offset;
  int matched;
  tb_beat_t *waiting;
  int waiting_count;
  long long bits;
  long long errors;
  long long payload_symbols;
  long long unmatched_blocks;
  long long beats_scored;

  /* Latency of beats that were not held, from the ADC block that holds the last symbol after
     the delay ahead of the equalizer and from the ADC block of the first symbol */
  long long latency_min;
  long long latency_max;
  long long first_min;
  long long first_max;
  long long latency_count;
  long long held_count;
  long long held_min;

  /* Sent superframe of the last scored beat and beats with a filled unused slot */
  long long last_tx_sf;
  long long slot_errors;

  /* Sent symbols left out of the count, as superframe, polarization mask and positions */
  long long skip_sf[TB_SKIPS];
  int skip_pols[TB_SKIPS];
  int skip_first[TB_SKIPS];
  int skip_last[TB_SKIPS];
  int skip_count;
  long long skipped;
} tb_ber_t;

#ifdef __cplusplus
extern "C" {
#endif

/* Register offsets from the software header */
int tb_reg(const char *name) {
  static const struct {
    const char *name;
    unsigned offset;
  } table[] = {
      {"ID", MSL_ID},
      {"BUILD", MSL_BUILD},
      {"CMD", MSL_CMD},
      {"COMMIT_SF", MSL_COMMIT_SF},
      {"COMMIT_STATUS", MSL_COMMIT_STATUS},
      {"IRQ_STATUS", MSL_IRQ_STATUS},
      {"IRQ_ENABLE", MSL_IRQ_ENABLE},
      {"SF_COUNT", MSL_SF_COUNT},
      {"TIMER", MSL_TIMER},
      {"SEQ_STATUS", MSL_SEQ_STATUS},
      {"SEQ_STEP1", MSL_SEQ_STEP(1)},
      {"TIM_DELAY", MSL_TIM_DELAY},
      {"TIM_PHASE", MSL_TIM_PHASE},
      {"FRM_LOSS", MSL_FRM_LOSS},
      {"CD_ADDR", MSL_CD_ADDR},
      {"CD_DATA", MSL_CD_DATA},
      {"EQ_TAP_ADDR", MSL_EQ_TAP_ADDR},
      {"EQ_TAP_DATA", MSL_EQ_TAP_DATA},
      {"MON_INTERVAL", MSL_MON_INTERVAL},
      {"FRM_STATUS", MSL_FRM_STATUS},
      {"MON_DROP", MSL_MON_DROP},
      {"MON_LOCK_LOSS", MSL_MON_LOCK_LOSS},
      {"MON_SLIP", MSL_MON_SLIP},
      {"MON_RELOCK", MSL_MON_RELOCK},
      {"MON_ALIGN", MSL_MON_ALIGN},
      {"MON_TIMEOUT", MSL_MON_TIMEOUT},
      {"TIM_STATUS", MSL_TIM_STATUS},
      {"FRQ_EST", MSL_FRQ_EST},
      {"CMD_TIM_LOAD", MSL_CMD_TIM_LOAD},
      {"CFG_MODE", MSL_CFG_MODE},
      {"CFG_ING", MSL_CFG_ING},
      {"CFG_SKEW0", MSL_CFG_SKEW(0)},
      {"CFG_TIM", MSL_CFG_TIM},
      {"CFG_EQ", MSL_CFG_EQ},
      {"CFG_FRQ", MSL_CFG_FRQ},
      {"CFG_DMP_SCALE", MSL_CFG_DMP_SCALE},
      {"CFG_LABEL0", MSL_CFG_LABEL(0)},
      {"STG_OFFSET", MSL_STG_OFFSET},
      {"CMD_START", MSL_CMD_START},
      {"CMD_STOP", MSL_CMD_STOP},
      {"CMD_APPLY_NOW", MSL_CMD_APPLY_NOW},
      {"CMD_CANCEL", MSL_CMD_CANCEL},
      {"CMD_CNT_CLEAR", MSL_CMD_CNT_CLEAR},
      {"CMD_EQ_SNAP", MSL_CMD_EQ_SNAP},
      {"COMMIT_STATUS_PENDING", MSL_COMMIT_STATUS_PENDING},
      {"COMMIT_STATUS_STAGED", MSL_COMMIT_STATUS_STAGED},
      {"COMMIT_STATUS_TRAVEL", MSL_COMMIT_STATUS_TRAVEL},
      {"IRQ_COMMIT_DONE", MSL_IRQ_COMMIT_DONE},
      {"STEP_LOCKED", MSL_STEP_LOCKED},
      {"ID_VALUE", MSL_ID_VALUE},
  };
  size_t k;
  for (k = 0; k < sizeof(table) / sizeof(table[0]); k++)
    if (!strcmp(table[k].name, name)) return (int)table[k].offset;
  fprintf(stderr, "tb_reg: unknown register name %s\n", name);
  return -1;
}

static tb_ber_t *ber_alloc(int p, tb_tx_t *tx) {
  tb_ber_t *ber = (tb_ber_t *)calloc(1, sizeof(*ber));
  msl_geom_t geom;
  if (!ber || msl_geom_init(&geom, p) != 0) {
    free(ber);
    return NULL;
  }
  ber->waiting = (tb_beat_t *)calloc((size_t)(2 * geom.blocks_per_sf), sizeof(tb_beat_t));
  if (!ber->waiting) {
    free(ber);
    return NULL;
  }
  if (!tx) {
    tx = (tb_tx_t *)calloc(1, sizeof(*tx));
    if (!tx) {
      free(ber->waiting);
      free(ber);
      return NULL;
    }
    tx->sf = -1;
    tx->last_pos = MSL_SF_LEN;
    tx->delay_samples = 1;
  }
  ber->tx = tx;
  ber->p = p;
  ber->llr_slots = geom.llr_slots;
  ber->blocks_per_sf = geom.blocks_per_sf;
  ber->rx_sf = -1;
  ber->rx_last_bidx = -1;
  ber->latency_min = -1;
  ber->first_min = -1;
  ber->held_min = -1;
  ber->last_tx_sf = -1;
  return ber;
}

void *tb_ber_new(int p) { return ber_alloc(p, NULL); }

/* A second counter that scores its own stream against the sent record of another one, so two
   streams are judged by the same labels, pairing and latency rules */
void *tb_ber_new_shared(void *source) {
  tb_ber_t *owner = (tb_ber_t *)source;
  if (!owner) return NULL;
  return ber_alloc(owner->p, owner->tx);
}

/* Record the symbols the channel sent in one cycle */
void tb_ber_tx(void *handle, long long cycle, const svOpenArrayHandle bits_x,
               const svOpenArrayHandle bits_y, const svOpenArrayHandle info) {
  tb_ber_t *ber = (tb_ber_t *)handle;
  int bx[MSL_P_MAX], by[MSL_P_MAX], inf[MSL_P_MAX];
  int k, i;
  msl_dpi_get_ints(bits_x, bx, ber->p);
  msl_dpi_get_ints(bits_y, by, ber->p);
  msl_dpi_get_ints(info, inf, ber->p);
  for (k = 0; k < ber->p; k++) {
    tb_tx_t *tx = ber->tx;
    int pos = (inf[k] >> MSL_INFO_SFPOS_LSB) & (MSL_SF_LEN - 1);
    int slot;

    /* Open the next superframe with every position unsent */
    if (pos < tx->last_pos) {
      tx->sf++;
      slot = (int)(tx->sf % TB_SF_RING);
      memset(tx->payload[slot], 0, sizeof(tx->payload[slot]));
      for (i = 0; i < MSL_SF_LEN; i++) tx->cycle[slot][i] = -1;
    }
    tx->last_pos = pos;

    slot = (int)(tx->sf % TB_SF_RING);
    tx->label[slot][pos][0] = bx[k];
    tx->label[slot][pos][1] = by[k];
    tx->payload[slot][pos] = (inf[k] >> MSL_INFO_PAYLOAD) & 1;
    tx->cycle[slot][pos] = cycle;
    tx->lane[slot][pos] = k;
  }
}

/* Sample delay ahead of the equalizer, which moves a late lane into a later block */
void tb_ber_delay(void *handle, int samples) { ((tb_ber_t *)handle)->tx->delay_samples = samples; }

static int beat_llr(const uint32_t *tdata, int slot_index, int slots, int bit) {
  int pos = (slot_index * slots + bit) * MSL_W_LLR;
  return (int)((tdata[pos / 32] >> (pos % 32)) & 0xf);
}

static int beat_field(const tb_ber_t *ber, const uint32_t *tuser, int offset, int width) {
  return (int)msl_cfg_field(tuser, 2 * ber->p + offset, width);
}

static int payload_marks(const tb_ber_t *ber, const uint32_t *tuser) {
  int m, count = 0;
  for (m = 0; m < 2 * ber->p; m++) count += (tuser[m / 32] >> (m % 32)) & 1;
  return count;
}

/* Whether a transmitted superframe is still held in the ring */
static int tx_held(const tb_ber_t *ber, long long tx_sf) {
  return tx_sf >= 0 && tx_sf <= ber->tx->sf && tx_sf > ber->tx->sf - TB_SF_RING;
}

/* Errors of one received block against a transmitted superframe. A symbol marked as payload
   that was not sent as payload, or the reverse, costs every bit of the format. */
static int skipped_symbol(const tb_ber_t *ber, long long tx_sf, int pos, int pol) {
  int k;
  for (k = 0; k < ber->skip_count; k++)
    if (ber->skip_sf[k] == tx_sf && ((ber->skip_pols[k] >> pol) & 1) && pos >= ber->skip_first[k] &&
        pos <= ber->skip_last[k])
      return 1;
  return 0;
}

static long long block_errors(const tb_ber_t *ber, long long tx_sf, const uint32_t *tdata,
                              const uint32_t *tuser, long long *symbols, long long *skipped) {
  static const int bits_of[4] = {2, 4, 5, 6};
  int bits = bits_of[beat_field(ber, tuser, 0, 2)];
  int bidx = beat_field(ber, tuser, 2, MSL_W_BIDX);
  int slot = (int)(tx_sf % TB_SF_RING);
  long long errors = 0;
  int m;
  *symbols = 0;
  *skipped = 0;
  for (m = 0; m < 2 * ber->p; m++) {
    int lane = m / 2, pol = m % 2;
    int pos = bidx * ber->p + lane;
    int marked = (tuser[m / 32] >> (m % 32)) & 1;
    int i;
    if (ber->tx->cycle[slot][pos] < 0 || marked != ber->tx->payload[slot][pos]) {
      errors += bits;
      if (marked) (*symbols)++;
      continue;
    }
    if (!marked) continue;
    if (skipped_symbol(ber, tx_sf, pos, pol)) {
      (*skipped)++;
      continue;
    }
    (*symbols)++;
    for (i = 0; i < bits; i++) {
      int hard = (beat_llr(tdata, m, ber->llr_slots, i) >> 3) & 1;
      if (hard != ((ber->tx->label[slot][pos][pol] >> i) & 1)) errors++;
    }
  }
  return errors;
}

/* Whether any symbol of a beat fills a slot beyond the bits of the beat's format */
static int unused_slot_filled(const tb_ber_t *ber, const uint32_t *tdata, const uint32_t *tuser) {
  static const int bits_of[4] = {2, 4, 5, 6};
  int bits = bits_of[beat_field(ber, tuser, 0, 2)];
  int m, i;
  for (m = 0; m < 2 * ber->p; m++)
    for (i = bits; i < ber->llr_slots; i++)
      if (beat_llr(tdata, m, ber->llr_slots, i) != 0) return 1;
  return 0;
}

/* Round a quotient down, also for a negative delay */
static long long floor_div(long long numerator, long long denominator) {
  long long quotient = numerator / denominator;
  if (numerator % denominator != 0 && (numerator < 0) != (denominator < 0)) quotient--;
  return quotient;
}

/* Score one beat of a paired superframe and take its latency */
static void check_beat(tb_ber_t *ber, const tb_beat_t *beat) {
  static const int bits_of[4] = {2, 4, 5, 6};
  long long tx_sf = beat->rx_sf + ber->sf_offset;
  int bidx = beat_field(ber, beat->tuser, 2, MSL_W_BIDX);
  int slot = (int)(tx_sf % TB_SF_RING);
  long long symbols, skipped, first, last, latency;
  int last_pos;

  ber->beats_scored++;
  ber->slot_errors += unused_slot_filled(ber, beat->tdata, beat->tuser);
  if (!tx_held(ber, tx_sf) || bidx >= ber->blocks_per_sf) {
    ber->unmatched_blocks++;
    return;
  }
  ber->last_tx_sf = tx_sf;
  ber->errors += block_errors(ber, tx_sf, beat->tdata, beat->tuser, &symbols, &skipped);
  ber->skipped += skipped;
  ber->bits += symbols * bits_of[beat_field(ber, beat->tuser, 0, 2)];
  ber->payload_symbols += symbols;

  /* Find the ADC blocks of the first symbol and of the delayed last symbol */
  last_pos = bidx * ber->p + ber->p - 1;
  first = ber->tx->cycle[slot][bidx * ber->p];
  last = ber->tx->cycle[slot][last_pos];
  if (first < 0 || last < 0) {
    ber->unmatched_blocks++;
    return;
  }
  last += floor_div(2 * ber->tx->lane[slot][last_pos] + ber->tx->delay_samples, 2 * ber->p);

  /* Take the latency of a beat that was not held */
  latency = beat->cycle - last;
  if (beat->held) {
    if (ber->held_min < 0 || latency < ber->held_min) ber->held_min = latency;
    ber->held_count++;
    return;
  }
  if (ber->latency_count == 0 || latency < ber->latency_min) ber->latency_min = latency;
  if (ber->latency_count == 0 || latency > ber->latency_max) ber->latency_max = latency;
  latency = beat->cycle - first;
  if (ber->latency_count == 0 || latency < ber->first_min) ber->first_min = latency;
  if (ber->latency_count == 0 || latency > ber->first_max) ber->first_max = latency;
  ber->latency_count++;
}

/* Take one accepted beat, held when it met TREADY low before. Returns the number of beats
   scored by this call. */
int tb_ber_beat(void *handle, long long cycle, int held, const svOpenArrayHandle tdata_words,
                const svOpenArrayHandle tuser_words) {
  tb_ber_t *ber = (tb_ber_t *)handle;
  tb_beat_t beat;
  long long best = -1, best_errors = 0, candidate, symbols, skipped;
  int k, scored, bidx;

  beat.cycle = cycle;
  beat.held = held;
  msl_dpi_get_ints(tdata_words, (int *)beat.tdata, MSL_TDATA_WORDS_MAX);
  msl_dpi_get_ints(tuser_words, (int *)beat.tuser, MSL_TUSER_WORDS_MAX);
  /* Count a superframe at its start or, when the start was dropped, at the block index wrap,
     also the first one after a restart */
  bidx = beat_field(ber, beat.tuser, 2, MSL_W_BIDX);
  if (beat_field(ber, beat.tuser, 2 + MSL_W_BIDX, 1) ||
      (ber->rx_last_bidx >= 0 && bidx <= ber->rx_last_bidx))
    ber->rx_sf++;
  ber->rx_last_bidx = bidx;
  beat.rx_sf = ber->rx_sf;
  if (ber->matched) {
    check_beat(ber, &beat);
    return 1;
  }

  /* Keep beats until a superframe start has been seen and a beat carries payload. Every
     sent superframe gives the sync word and pilots the same labels, so a beat without payload
     fits all of them. */
  if (ber->rx_sf < 0 || payload_marks(ber, beat.tuser) == 0) {
    if (ber->waiting_count == 2 * ber->blocks_per_sf) {
      ber->unmatched_blocks++;
      return 0;
    }
    ber->waiting[ber->waiting_count++] = beat;
    return 0;
  }

  /* Pair the received superframe with the sent one that fits this beat best */
  for (candidate = ber->tx->sf; tx_held(ber, candidate); candidate--) {
    long long e = block_errors(ber, candidate, beat.tdata, beat.tuser, &symbols, &skipped);
    if (best < 0 || e < best_errors) {
      best = candidate;
      best_errors = e;
    }
  }
  if (best < 0) {
    ber->unmatched_blocks++;
    return 0;
  }
  ber->sf_offset = best - ber->rx_sf;
  ber->matched = 1;

  /* Score the beats that waited, then this one */
  scored = ber->waiting_count + 1;
  for (k = 0; k < ber->waiting_count; k++) check_beat(ber, &ber->waiting[k]);
  ber->waiting_count = 0;
  check_beat(ber, &beat);
  return scored;
}

/* Take one beat that was never held */
long long tb_ber_rx(void *handle, long long cycle, const svOpenArrayHandle tdata_words,
                    const svOpenArrayHandle tuser_words) {
  return tb_ber_beat(handle, cycle, 0, tdata_words, tuser_words);
}

/* Pair the next received superframe afresh, after a relock */
void tb_ber_restart(void *handle) {
  tb_ber_t *ber = (tb_ber_t *)handle;
  ber->matched = 0;
  ber->rx_sf = -1;
  ber->rx_last_bidx = -1;
  ber->waiting_count = 0;
}

/* Leave symbols first to last of a sent superframe out of the count, on the polarizations of
   pols (bit 0 X, bit 1 Y). Returns -1 when the list is full. */
int tb_ber_skip(void *handle, long long tx_sf, int pols, int first, int last) {
  tb_ber_t *ber = (tb_ber_t *)handle;
  if (ber->skip_count == TB_SKIPS) return -1;
  ber->skip_sf[ber->skip_count] = tx_sf;
  ber->skip_pols[ber->skip_count] = pols;
  ber->skip_first[ber->skip_count] = first;
  ber->skip_last[ber->skip_count] = last;
  ber->skip_count++;
  return 0;
}

/* Bits, errors and the latency of the blocks that were not held */
void tb_ber_report(void *handle, long long *bits, long long *errors, int *latency_min,
                   int *latency_max, int *latency_count) {
  const tb_ber_t *ber = (const tb_ber_t *)handle;
  *bits = ber->bits;
  *errors = ber->errors;
  *latency_min = (int)ber->latency_min;
  *latency_max = (int)ber->latency_max;
  *latency_count = (int)ber->latency_count;
}

/* One result by name, -1 for an unknown name */
long long tb_ber_value(void *handle, const char *name) {
  const tb_ber_t *ber = (const tb_ber_t *)handle;
  if (!strcmp(name, "bits")) return ber->bits;
  if (!strcmp(name, "errors")) return ber->errors;
  if (!strcmp(name, "unmatched")) return ber->unmatched_blocks;
  if (!strcmp(name, "beats")) return ber->beats_scored;
  if (!strcmp(name, "symbols")) return ber->payload_symbols;
  if (!strcmp(name, "latency_min")) return ber->latency_min;
  if (!strcmp(name, "latency_max")) return ber->latency_max;
  if (!strcmp(name, "first_min")) return ber->first_min;
  if (!strcmp(name, "first_max")) return ber->first_max;
  if (!strcmp(name, "latency_count")) return ber->latency_count;
  if (!strcmp(name, "held_count")) return ber->held_count;
  if (!strcmp(name, "held_min")) return ber->held_min;
  if (!strcmp(name, "last_tx_sf")) return ber->last_tx_sf;
  if (!strcmp(name, "slot_errors")) return ber->slot_errors;
  if (!strcmp(name, "skipped")) return ber->skipped;
  fprintf(stderr, "tb_ber_value: unknown result %s\n", name);
  return -1;
}

/* AWGN theory of nearest-point decisions with the channel generator's labels, the decision
   the sign of a max-log LLR makes. Square formats are summed over rectangular cells, and each
   missing 32QAM corner is split along its diagonal by a numerical integral. */
static double gauss_interval(double low, double high, double mean, double sigma) {
  double scale = sqrt(2.0) * sigma;
  double upper = isinf(low) ? 1.0 : 0.5 * erfc((low - mean) / scale);
  double lower = isinf(high) ? 0.0 : 0.5 * erfc((high - mean) / scale);
  return upper - lower;
}

static int popcount(int value) {
  int count = 0;
  for (; value; value &= value - 1) count++;
  return count;
}

static int gray(int value) { return value ^ (value >> 1); }

double tb_ber_theory(int format, double esn0_db) {
  static const int bits_of[4] = {2, 4, 5, 6};
  static const int side_of[4] = {2, 4, 6, 8};
  int bits, side, largest, count = 0, n, a, b, k;
  int u[64], v[64], label[64], index[17][17];
  double energy = 0.0, sigma, total = 0.0;

  if (format < 0 || format > 3) return -1.0;
  bits = bits_of[format];
  side = side_of[format];
  largest = side - 1;

  /* List the points in demapper order with their labels */
  for (a = 0; a < 17; a++)
    for (b = 0; b < 17; b++) index[a][b] = -1;
  for (b = -largest; b <= largest; b += 2)
    for (a = -largest; a <= largest; a += 2) {
      if (format == 2 && abs(a) == 5 && abs(b) == 5) continue;
      u[count] = a;
      v[count] = b;
      if (format == 2)
        label[count] = count;
      else
        label[count] = gray((a + largest) / 2) | (gray((b + largest) / 2) << (bits / 2));
      index[a + 8][b + 8] = label[count];
      energy += (double)(a * a + b * b);
      count++;
    }
  energy /= count;
  sigma = sqrt(energy / pow(10.0, esn0_db / 10.0) / 2.0);

  for (n = 0; n < count; n++)
    for (a = -largest; a <= largest; a += 2) {
      double x_low = a == -largest ? -INFINITY : a - 1.0;
      double x_high = a == largest ? INFINITY : a + 1.0;
      double px = gauss_interval(x_low, x_high, u[n], sigma);
      for (b = -largest; b <= largest; b += 2) {
        double y_low = b == -largest ? -INFINITY : b - 1.0;
        double y_high = b == largest ? INFINITY : b + 1.0;
        int sign_a = a > 0 ? 1 : -1, sign_b = b > 0 ? 1 : -1;
        double mean_x, mean_y, near_x = 0.0, corner, step, top;
        int flat, tall;

        if (index[a + 8][b + 8] >= 0) {
          total += px * gauss_interval(y_low, y_high, v[n], sigma) *
                   popcount(index[a + 8][b + 8] ^ label[n]);
          continue;
        }

        /* Split the corner: x > 4 and 4 < y < x goes to the flat neighbour */
        mean_x = sign_a * u[n];
        mean_y = sign_b * v[n];
        top = fmax(4.0, mean_x) + 12.0 * sigma;
        step = (top - 4.0) / 4000.0;
        for (k = 0; k <= 4000; k++) {
          double x = 4.0 + k * step;
          double weight = (k == 0 || k == 4000) ? 1.0 : (k % 2 ? 4.0 : 2.0);
          double density = exp(-(x - mean_x) * (x - mean_x) / (2.0 * sigma * sigma)) /
                           (sqrt(2.0 * M_PI) * sigma);
          near_x += weight * density * gauss_interval(4.0, x, mean_y, sigma);
        }
        near_x *= step / 3.0;
        corner = gauss_interval(4.0, INFINITY, mean_x, sigma) *
                 gauss_interval(4.0, INFINITY, mean_y, sigma);
        flat = index[a + 8][3 * sign_b + 8];
        tall = index[3 * sign_a + 8][b + 8];
        total += near_x * popcount(flat ^ label[n]);
        total += (corner - near_x) * popcount(tall ^ label[n]);
      }
    }
  return total / ((double)count * bits);
}

#ifdef __cplusplus
}
#endif
