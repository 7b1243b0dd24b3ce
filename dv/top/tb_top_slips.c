/* Symbol scorer of the slips flow */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "msl_model.h"
#include "msl_model_dpi.h"
#include "msl_channel.h"

#define SLIPS_RING 8

typedef struct {
  int p;
  int llr_slots;
  int blocks_per_sf;

  /* Sent labels and payload flags per superframe position */
  int label[SLIPS_RING][MSL_SF_LEN][2];
  int payload[SLIPS_RING][MSL_SF_LEN];
  int sent[SLIPS_RING][MSL_SF_LEN];
  long long tx_sf;
  int tx_last_pos;

  /* Received superframes and their pairing with the sent ones */
  long long rx_sf;
  int rx_last_bidx;
  long long offset;
  int matched;
} tb_slips_t;

#ifdef __cplusplus
extern "C" {
#endif

void *tb_slips_new(int p) {
  tb_slips_t *h = (tb_slips_t *)calloc(1, sizeof(*h));
  msl_geom_t geom;
  if (!h || msl_geom_init(&geom, p) != 0) {
    free(h);
    return NULL;
  }
  h->p = p;
  h->llr_slots = geom.llr_slots;
  h->blocks_per_sf = geom.blocks_per_sf;
  h->tx_sf = -1;
  h->tx_last_pos = MSL_SF_LEN;
  h->rx_sf = -1;
  h->rx_last_bidx = -1;
  return h;
}

/* Record one block of sent symbols */
void tb_slips_tx(void *handle, const svOpenArrayHandle bits_x, const svOpenArrayHandle bits_y,
                 const svOpenArrayHandle info) {
  tb_slips_t *h = (tb_slips_t *)handle;
  int bx[MSL_P_MAX], by[MSL_P_MAX], inf[MSL_P_MAX];
  int k, slot;
  msl_dpi_get_ints(bits_x, bx, h->p);
  msl_dpi_get_ints(bits_y, by, h->p);
  msl_dpi_get_ints(info, inf, h->p);
  for (k = 0; k < h->p; k++) {
    int pos = (inf[k] >> MSL_INFO_SFPOS_LSB) & (MSL_SF_LEN - 1);

    /* Open the next superframe */
    if (pos < h->tx_last_pos) {
      h->tx_sf++;
      slot = (int)(h->tx_sf % SLIPS_RING);
      memset(h->sent[slot], 0, sizeof(h->sent[slot]));
    }
    h->tx_last_pos = pos;

    slot = (int)(h->tx_sf % SLIPS_RING);
    h->label[slot][pos][0] = bx[k];
    h->label[slot][pos][1] = by[k];
    h->payload[slot][pos] = (inf[k] >> MSL_INFO_PAYLOAD) & 1;
    h->sent[slot][pos] = 1;
  }
}

static int field_of(const tb_slips_t *h, const uint32_t *tuser, int offset, int width) {
  return (int)msl_cfg_field(tuser, 2 * h->p + offset, width);
}

/* Bit errors of every slot of one beat against a sent superframe, -1 for a slot without
   payload and -2 for a wrong payload mark, which costs every bit in the total */
static long long slot_errors(const tb_slips_t *h, long long tx_sf, const uint32_t *tdata,
                             const uint32_t *tuser, int *errors) {
  static const int bits_of[4] = {2, 4, 5, 6};
  int bits = bits_of[field_of(h, tuser, 0, 2)];
  int bidx = field_of(h, tuser, 2, MSL_W_BIDX);
  int slot = (int)(tx_sf % SLIPS_RING);
  long long total = 0;
  int m, i;
  for (m = 0; m < 2 * h->p; m++) {
    int pos = bidx * h->p + m / 2;
    int marked = (tuser[m / 32] >> (m % 32)) & 1;
    errors[m] = -1;
    if (bidx >= h->blocks_per_sf || !h->sent[slot][pos] || marked != h->payload[slot][pos]) {
      errors[m] = -2;
      total += bits;
      continue;
    }
    if (!marked) continue;
    errors[m] = 0;
    for (i = 0; i < bits; i++) {
      int llr_pos = (m * h->llr_slots + i) * MSL_W_LLR;
      int hard = (int)((tdata[llr_pos / 32] >> (llr_pos % 32)) >> 3) & 1;
      if (hard != ((h->label[slot][pos][m % 2] >> i) & 1)) errors[m]++;
    }
    total += errors[m];
  }
  return total;
}

static int held(const tb_slips_t *h, long long tx_sf) {
  return tx_sf >= 0 && tx_sf <= h->tx_sf && tx_sf > h->tx_sf - SLIPS_RING;
}

/* Score one accepted beat. Returns its sent superframe, -1 while the stream is not paired
   and -2 when the paired superframe is no longer held. */
long long tb_slips_beat(void *handle, const svOpenArrayHandle tdata_words,
                        const svOpenArrayHandle tuser_words,
                        const svOpenArrayHandle slot_errors_out) {
  tb_slips_t *h = (tb_slips_t *)handle;
  uint32_t tdata[MSL_TDATA_WORDS_MAX], tuser[MSL_TUSER_WORDS_MAX];
  int errors[2 * MSL_P_MAX];
  long long candidate, best = -1, best_total = 0;
  int bidx, m, marks = 0;

  msl_dpi_get_ints(tdata_words, (int *)tdata, MSL_TDATA_WORDS_MAX);
  msl_dpi_get_ints(tuser_words, (int *)tuser, MSL_TUSER_WORDS_MAX);
  for (m = 0; m < 2 * h->p; m++) errors[m] = -1;

  /* Count a superframe at its start or at a block index wrap */
  bidx = field_of(h, tuser, 2, MSL_W_BIDX);
  if (field_of(h, tuser, 2 + MSL_W_BIDX, 1) || (h->rx_sf >= 0 && bidx <= h->rx_last_bidx))
    h->rx_sf++;
  h->rx_last_bidx = bidx;

  /* Pair on the first beat with payload after a superframe start */
  if (!h->matched) {
    for (m = 0; m < 2 * h->p; m++) marks += (tuser[m / 32] >> (m % 32)) & 1;
    if (h->rx_sf < 0 || marks == 0) {
      msl_dpi_put_ints(slot_errors_out, errors, 2 * h->p);
      return -1;
    }
    for (candidate = h->tx_sf; held(h, candidate); candidate--) {
      long long total = slot_errors(h, candidate, tdata, tuser, errors);
      if (best < 0 || total < best_total) {
        best = candidate;
        best_total = total;
      }
    }
    if (best < 0) {
      msl_dpi_put_ints(slot_errors_out, errors, 2 * h->p);
      return -1;
    }
    h->offset = best - h->rx_sf;
    h->matched = 1;
  }

  candidate = h->rx_sf + h->offset;
  if (!held(h, candidate)) {
    msl_dpi_put_ints(slot_errors_out, errors, 2 * h->p);
    return -2;
  }
  slot_errors(h, candidate, tdata, tuser, errors);
  msl_dpi_put_ints(slot_errors_out, errors, 2 * h->p);
  return candidate;
}

#ifdef __cplusplus
}
#endif
