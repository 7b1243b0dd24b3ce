/* Frame sync and slip correction model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"
#include "msl_model_dpi.h"

#define FRM_LATENCY 5
#define FRM_QUEUE (FRM_LATENCY - 2)
#define FRM_PEVM_LAG 3
#define FRM_PILOTS (MSL_SF_LEN / MSL_SUB_LEN)
#define FRM_MATCH_MIN 112

typedef struct {
  int x[2 * MSL_P_MAX];
  int y[2 * MSL_P_MAX];
  int tag;
  int search;
  int loss_n;
} frm_block_t;

typedef struct {
  int corr[2];
  uint32_t pow[2];
  int valid;
} frm_pevm_t;

struct msl_frame_model {
  msl_geom_t geom;
  int seq_bits[2][2 * MSL_SYNC_LEN];
  int pilot_bits[2][FRM_PILOTS][2];
  int sync_rot[2][4][MSL_SYNC_LEN][2];

  /* Input history: [0] two blocks back, [1] previous, [2] the block being decided */
  frm_block_t hist[3];
  int have_current;

  /* Search and lock */
  int rec_valid;
  int rec_lane;
  int rec_swap;
  int countdown;
  int locked;
  int miss;
  int found_offset;
  int found_bidx;
  int found_swap;
  int align_dir;

  /* Pilot correction state per polarization */
  int corr[2];

  /* Alignment monitor */
  int totals[3];
  int all_aligned;
  int last_pilot_quad[2][3];
  int last_pilot_valid;

  msl_frame_out_t queue[FRM_QUEUE];
  int queue_pos;
  msl_frame_out_t out;

  /* Pilot terms, which leave three cycles after the block */
  frm_pevm_t pevm_line[FRM_PEVM_LAG];
  int pevm_pos;
};

/* Sequence bits of one polarization from the 15-bit LFSR */
static void frame_lfsr(int seed, int *bits, int count) {
  int state = seed;
  int k;
  for (k = 0; k < count; k++) {
    int feedback = ((state >> 14) ^ (state >> 13)) & 1;
    bits[k] = (state >> 14) & 1;
    state = ((state << 1) | feedback) & 0x7fff;
  }
}

static void frame_tables(int bits_out[2][636]) {
  frame_lfsr(0x4D2B, bits_out[0], 636);
  frame_lfsr(0x1234, bits_out[1], 636);
}

static void pilot_bits_of(int bits[636], int k, int *bi, int *bq) {
  int base = (k == 0) ? 0 : (k == 1) ? 64 : 128 + 2 * (k - 2);
  *bi = bits[base];
  *bq = bits[base + 1];
}

void msl_frame_sequences(msl_frame_seq_t *seq) {
  int bits[2][636];
  int pol, k;
  frame_tables(bits);
  for (pol = 0; pol < 2; pol++) {
    for (k = 0; k < MSL_SYNC_LEN; k++) {
      seq->sync_re[pol][k] = bits[pol][2 * k] ? -1 : 1;
      seq->sync_im[pol][k] = bits[pol][2 * k + 1] ? -1 : 1;
    }
    for (k = 0; k < FRM_PILOTS; k++) {
      int bi, bq;
      pilot_bits_of(bits[pol], k, &bi, &bq);
      seq->pilot_re[pol][k] = bi ? -1 : 1;
      seq->pilot_im[pol][k] = bq ? -1 : 1;
    }
  }
}

static int quadrant_of(int si, int sq) { return 2 * sq + (si ^ sq); }

static int sign_bit(int value) { return value < 0; }

/* Raw quadrant of a received symbol against a reference pilot */
static int raw_quadrant(int re, int im, const int ref[2]) {
  return (quadrant_of(sign_bit(re), sign_bit(im)) - quadrant_of(ref[0], ref[1]) + 4) & 3;
}

msl_frame_model_t *msl_frame_create(int p) {
  msl_frame_model_t *model = (msl_frame_model_t *)calloc(1, sizeof(*model));
  int bits[2][636];
  int pol, q, m, k;
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  frame_tables(bits);
  for (pol = 0; pol < 2; pol++) {
    for (k = 0; k < FRM_PILOTS; k++)
      pilot_bits_of(bits[pol], k, &model->pilot_bits[pol][k][0], &model->pilot_bits[pol][k][1]);

    /* Rotate the sync word by q quadrants: (bI, bQ) -> (~bQ, bI) per step */
    for (m = 0; m < MSL_SYNC_LEN; m++) {
      int bi = bits[pol][2 * m];
      int bq = bits[pol][2 * m + 1];
      for (q = 0; q < 4; q++) {
        int next_i = !bq;
        int next_q = bi;
        model->sync_rot[pol][q][m][0] = bi;
        model->sync_rot[pol][q][m][1] = bq;
        bi = next_i;
        bq = next_q;
      }
    }
  }
  return model;
}

void msl_frame_destroy(msl_frame_model_t *model) { free(model); }

static void frame_reset(msl_frame_model_t *model) {
  memset(model->hist, 0, sizeof(model->hist));
  model->have_current = 0;
  model->rec_valid = 0;
  model->rec_lane = 0;
  model->rec_swap = 0;
  model->countdown = 0;
  model->locked = 0;
  model->miss = 0;
  model->found_offset = 0;
  model->found_bidx = 0;
  model->found_swap = 0;
  model->align_dir = 0;
  model->corr[0] = 0;
  model->corr[1] = 0;
  memset(model->totals, 0, sizeof(model->totals));
  model->all_aligned = 0;
  memset(model->last_pilot_quad, 0, sizeof(model->last_pilot_quad));
  model->last_pilot_valid = 0;
  memset(model->queue, 0, sizeof(model->queue));
  model->queue_pos = 0;
  memset(&model->out, 0, sizeof(model->out));
  memset(model->pevm_line, 0, sizeof(model->pevm_line));
  model->pevm_pos = 0;
}

void msl_frame_peek(const msl_frame_model_t *model, int rst_n, msl_frame_out_t *out) {
  if (!rst_n) {
    memset(out, 0, sizeof(*out));
    return;
  }
  *out = model->out;
}

/* Sign bit of symbol at stream position pos, counted from lane 0 of hist[0] */
static void stream_bits(const msl_frame_model_t *model, int pol, int pos, int *bi, int *bq) {
  int p = model->geom.p;
  const frm_block_t *blk = &model->hist[pos / p];
  const int *bus = pol ? blk->y : blk->x;
  int lane = pos % p;
  *bi = sign_bit(bus[2 * lane]);
  *bq = sign_bit(bus[2 * lane + 1]);
}

/* Reference word ref found on input pol for the word ending at pos */
static int word_found(const msl_frame_model_t *model, int pol, int ref, int end_pos) {
  int q, m;
  int rx[MSL_SYNC_LEN][2];
  for (m = 0; m < MSL_SYNC_LEN; m++)
    stream_bits(model, pol, end_pos - (MSL_SYNC_LEN - 1) + m, &rx[m][0], &rx[m][1]);
  for (q = 0; q < 4; q++) {
    int match = 0;
    for (m = 0; m < MSL_SYNC_LEN; m++) {
      match += rx[m][0] == model->sync_rot[ref][q][m][0];
      match += rx[m][1] == model->sync_rot[ref][q][m][1];
    }
    if (match >= FRM_MATCH_MIN) return 1;
  }
  return 0;
}

/* Hit at end lane of the current block: 0 none, 1 normal, 2 swap */
static int lane_hit(const msl_frame_model_t *model, int lane) {
  int end_pos = 2 * model->geom.p + lane;
  if (word_found(model, 0, 0, end_pos) && word_found(model, 1, 1, end_pos)) return 1;
  if (word_found(model, 1, 0, end_pos) && word_found(model, 0, 1, end_pos)) return 2;
  return 0;
}

static int sat_neg(int value) { return value == -512 ? 511 : -value; }

static void rotate_back(int *re, int *im, int corr) {
  int i = *re, q = *im;
  switch (corr & 3) {
    case 1:
      *re = q;
      *im = sat_neg(i);
      break;
    case 2:
      *re = sat_neg(i);
      *im = sat_neg(q);
      break;
    case 3:
      *re = sat_neg(q);
      *im = i;
      break;
    default:
      break;
  }
}

static int tag_bidx(int tag) { return (tag >> MSL_TAG_BIDX_LSB) & ((1 << MSL_W_BIDX) - 1); }
static int tag_aligned(int tag) { return (tag >> MSL_TAG_ALIGNED) & 1; }

/* Raw quadrant of the symbol at lane of a block against pilot k of pol */
static int block_quadrant(const msl_frame_model_t *model, const frm_block_t *blk, int pol,
                          int lane, int k) {
  const int *bus = pol ? blk->y : blk->x;
  return raw_quadrant(bus[2 * lane], bus[2 * lane + 1], model->pilot_bits[pol][k]);
}

/* Decide hist[2], with hist[1] before it and the block now arriving after it */
static void frame_decide(msl_frame_model_t *model, const frm_block_t *next,
                         msl_frame_out_t *res) {
  int p = model->geom.p;
  int subs = model->geom.sub_blocks;
  int bps = model->geom.blocks_per_sf;
  frm_block_t *cur = &model->hist[2];
  const frm_block_t *prev = &model->hist[1];
  int tag = cur->tag;
  int bidx = tag_bidx(tag);
  int aligned = tag_aligned(tag);
  int locked_before = model->locked;
  int lane, pol, j;

  memset(res, 0, sizeof(*res));
  memcpy(res->frm_x, cur->x, sizeof(int) * 2 * p);
  memcpy(res->frm_y, cur->y, sizeof(int) * 2 * p);
  res->frm_tag = tag;

  /* Search for the sync word pair */
  if (cur->search) {
    int hit = 0, hit_lane = 0;
    model->locked = 0;
    model->miss = 0;
    if (!model->rec_valid || model->countdown == 0) {
      for (lane = 0; lane < p && !hit; lane++) {
        hit = lane_hit(model, lane);
        hit_lane = lane;
      }
    }
    if (!model->rec_valid) {
      if (hit) {
        model->rec_valid = 1;
        model->rec_lane = hit_lane;
        model->rec_swap = hit == 2;
        model->countdown = bps - 1;
      }
    } else if (model->countdown > 0) {
      model->countdown--;
    } else if (hit && hit_lane == model->rec_lane && (hit == 2) == model->rec_swap) {
      int start = hit_lane - (MSL_SYNC_LEN - 1);
      int blocks_back = (start >= 0) ? 0 : (-start + p - 1) / p;
      res->frm_found = 1;
      model->found_offset = ((start % p) + p) % p;
      model->found_bidx = blocks_back;
      model->found_swap = hit == 2;
      model->countdown = bps - 1;
    } else if (hit) {
      model->rec_lane = hit_lane;
      model->rec_swap = hit == 2;
      model->countdown = bps - 1;
    } else {
      model->rec_valid = 0;
    }
  } else {
    model->rec_valid = 0;

    /* Sync check on the block holding the last sync symbol */
    if (aligned && bidx == (MSL_SYNC_LEN - 1) / p) {
      if (lane_hit(model, (MSL_SYNC_LEN - 1) % p) == 1) {
        model->locked = 1;
        model->miss = 0;
      } else {
        int limit = cur->loss_n > 1 ? cur->loss_n : 1;
        model->miss++;
        if (model->miss >= limit) {
          res->frm_lost = 1;
          model->locked = 0;
          model->miss = 0;
        }
      }
    }
  }

  /* Pilot votes and quadrant correction */
  if (aligned) {
    int corrections = 0;
    int errors = 0;
    for (pol = 0; pol < 2; pol++) {
      int quad[MSL_P_MAX / MSL_SUB_LEN + 2];
      int present[MSL_P_MAX / MSL_SUB_LEN + 2];
      int *bus = pol ? res->frm_y : res->frm_x;
      int kprev = tag_bidx(prev->tag) * subs + subs - 1;
      int knext = tag_bidx(next->tag) * subs;

      present[0] = tag_aligned(prev->tag);
      quad[0] = present[0] ? block_quadrant(model, prev, pol, MSL_SUB_LEN * (subs - 1),
                                            kprev % FRM_PILOTS)
                           : 0;
      for (j = 0; j < subs; j++) {
        present[j + 1] = 1;
        quad[j + 1] = block_quadrant(model, cur, pol, MSL_SUB_LEN * j, (bidx * subs + j) % FRM_PILOTS);
      }
      present[subs + 1] = tag_aligned(next->tag);
      quad[subs + 1] =
          present[subs + 1] ? block_quadrant(model, next, pol, 0, knext % FRM_PILOTS) : 0;

      for (j = 0; j < subs; j++) {
        int a_prev = quad[j], a_k = quad[j + 1], a_next = quad[j + 2];
        int p_prev = present[j], p_next = present[j + 2];
        int c = model->corr[pol];
        int d;
        if ((p_prev && a_k == a_prev) || (p_next && a_k == a_next))
          c = a_k;
        else if (p_prev && p_next && a_prev == a_next)
          c = a_prev;
        if (c != model->corr[pol]) corrections++;
        model->corr[pol] = c;

        for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++)
          rotate_back(&bus[2 * lane], &bus[2 * lane + 1], c);

        /* Correlate the corrected pilot with the known one, and take its power before */
        {
          const int *bits = model->pilot_bits[pol][(bidx * subs + j) % FRM_PILOTS];
          const int *raw = pol ? cur->y : cur->x;
          int lane0 = MSL_SUB_LEN * j;
          int term = (bits[0] ? -bus[2 * lane0] : bus[2 * lane0]) +
                     (bits[1] ? -bus[2 * lane0 + 1] : bus[2 * lane0 + 1]);
          uint32_t power = (uint32_t)(raw[2 * lane0] * raw[2 * lane0] +
                                      raw[2 * lane0 + 1] * raw[2 * lane0 + 1]);
          if (pol) {
            res->frm_pevm_corr_y += term;
            res->frm_pevm_pow_y += power;
          } else {
            res->frm_pevm_corr_x += term;
            res->frm_pevm_pow_x += power;
          }
        }

        d = (a_k - c + 4) & 3;
        errors += (d == 0) ? 0 : (d == 2) ? 2 : 1;
      }
    }
    res->frm_slip_count = locked_before ? corrections : 0;
    res->frm_pilot_err = errors;
    res->frm_pilot_valid = 1;
    res->frm_pevm_valid = errors == 0;
  }

  /* Alignment monitor over the pilots of one superframe */
  if (aligned) {
    int offsets[3] = {-1, 0, 1};
    if (bidx == 0) {
      memset(model->totals, 0, sizeof(model->totals));
      model->all_aligned = 1;
      model->last_pilot_valid = 0;
    }
    for (j = 0; j < subs; j++) {
      int k = (bidx * subs + j) % FRM_PILOTS;
      int quad[2][3];
      int o;
      for (pol = 0; pol < 2; pol++) {
        for (o = 0; o < 3; o++) {
          int lane_o = MSL_SUB_LEN * j + offsets[o];
          if (lane_o < 0)
            quad[pol][o] = block_quadrant(model, prev, pol, p - 1, k);
          else
            quad[pol][o] = block_quadrant(model, cur, pol, lane_o, k);
        }
      }
      if (k >= 1 && model->last_pilot_valid) {
        for (pol = 0; pol < 2; pol++)
          for (o = 0; o < 3; o++) model->totals[o] += quad[pol][o] == model->last_pilot_quad[pol][o];
      }
      memcpy(model->last_pilot_quad, quad, sizeof(quad));
      model->last_pilot_valid = 1;
    }
    if (bidx == bps - 1 && model->all_aligned && locked_before) {
      int cm = model->totals[0], c0 = model->totals[1], cp = model->totals[2];
      if (cp > c0 && cp >= cm && cp >= 256) {
        res->frm_align_step = 1;
        model->align_dir = 1;
      } else if (cm > c0 && cm > cp && cm >= 256) {
        res->frm_align_step = 1;
        model->align_dir = 0;
      }
      if (res->frm_align_step) model->locked = 0;
    }
  } else {
    model->all_aligned = 0;
    model->last_pilot_valid = 0;
  }

  res->frm_offset = model->found_offset;
  res->frm_sf_bidx = model->found_bidx;
  res->frm_swap = model->found_swap;
  res->frm_locked = model->locked;
  res->frm_align_dir = model->align_dir;
}

void msl_frame_step(msl_frame_model_t *model, const msl_frame_in_t *in, msl_frame_out_t *out) {
  frm_block_t next;
  msl_frame_out_t res;
  int p = model->geom.p;

  msl_frame_peek(model, in->rst_n, out);
  if (!in->rst_n) {
    frame_reset(model);
    return;
  }

  memset(&next, 0, sizeof(next));
  memcpy(next.x, in->cpr_x, sizeof(int) * 2 * p);
  memcpy(next.y, in->cpr_y, sizeof(int) * 2 * p);
  next.tag = in->cpr_tag;
  next.search = in->seq_frm_search;
  next.loss_n = in->reg_frm_loss_n;

  /* Decide the block before this one, which needs this block's first pilot */
  if (model->have_current)
    frame_decide(model, &next, &res);
  else
    memset(&res, 0, sizeof(res));

  /* Shift the history */
  model->hist[0] = model->hist[1];
  model->hist[1] = model->hist[2];
  model->hist[2] = next;
  model->have_current = 1;

  /* Output register after the remaining latency */
  model->out = model->queue[model->queue_pos];
  model->queue[model->queue_pos] = res;
  model->queue_pos = (model->queue_pos + 1) % FRM_QUEUE;

  /* Delay the pilot terms of the block leaving now */
  {
    frm_pevm_t leaving, *slot = &model->pevm_line[model->pevm_pos];
    leaving.corr[0] = model->out.frm_pevm_corr_x;
    leaving.corr[1] = model->out.frm_pevm_corr_y;
    leaving.pow[0] = model->out.frm_pevm_pow_x;
    leaving.pow[1] = model->out.frm_pevm_pow_y;
    leaving.valid = model->out.frm_pevm_valid;
    model->out.frm_pevm_corr_x = slot->corr[0];
    model->out.frm_pevm_corr_y = slot->corr[1];
    model->out.frm_pevm_pow_x = slot->pow[0];
    model->out.frm_pevm_pow_y = slot->pow[1];
    model->out.frm_pevm_valid = slot->valid;
    *slot = leaving;
    model->pevm_pos = (model->pevm_pos + 1) % FRM_PEVM_LAG;
  }
}

/* DPI */
#ifdef __cplusplus
extern "C" {
#endif

void *msl_frame_model_new(int p) { return msl_frame_create(p); }

void msl_frame_model_step(void *handle, int rst_n, const svOpenArrayHandle cpr_x,
                          const svOpenArrayHandle cpr_y, int cpr_tag, int seq_frm_search,
                          int reg_frm_loss_n, const svOpenArrayHandle frm_x,
                          const svOpenArrayHandle frm_y, int *frm_tag, int *frm_found,
                          int *frm_offset, int *frm_sf_bidx, int *frm_swap, int *frm_locked,
                          int *frm_lost, int *frm_slip_count, int *frm_align_step,
                          int *frm_align_dir, int *frm_pilot_err, int *frm_pilot_valid) {
  msl_frame_model_t *model = (msl_frame_model_t *)handle;
  msl_frame_in_t in;
  msl_frame_out_t out;
  int p = model->geom.p;

  in.rst_n = rst_n;
  msl_dpi_get_ints(cpr_x, in.cpr_x, 2 * p);
  msl_dpi_get_ints(cpr_y, in.cpr_y, 2 * p);
  in.cpr_tag = cpr_tag;
  in.seq_frm_search = seq_frm_search;
  in.reg_frm_loss_n = reg_frm_loss_n;
  msl_frame_step(model, &in, &out);
  msl_dpi_put_ints(frm_x, out.frm_x, 2 * p);
  msl_dpi_put_ints(frm_y, out.frm_y, 2 * p);
  *frm_tag = out.frm_tag;
  *frm_found = out.frm_found;
  *frm_offset = out.frm_offset;
  *frm_sf_bidx = out.frm_sf_bidx;
  *frm_swap = out.frm_swap;
  *frm_locked = out.frm_locked;
  *frm_lost = out.frm_lost;
  *frm_slip_count = out.frm_slip_count;
  *frm_align_step = out.frm_align_step;
  *frm_align_dir = out.frm_align_dir;
  *frm_pilot_err = out.frm_pilot_err;
  *frm_pilot_valid = out.frm_pilot_valid;
}

#ifdef __cplusplus
}
#endif
