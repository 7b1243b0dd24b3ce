/* Frame slip correction, floating-point twin */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"
#include "msl_model_float_frame.h"

#define FRMF_SUBS_MAX (MSL_P_MAX / MSL_SUB_LEN)

/* Only the pilot correction of an aligned stream is modelled. Search, lock and the
   alignment monitor decide control, not symbol values. */
struct msl_frame_float {
  msl_geom_t geom;
  msl_frame_seq_t seq;
  int held;
  int held_tag;
  double held_x[2 * MSL_P_MAX];
  double held_y[2 * MSL_P_MAX];
  int held_vote[2][FRMF_SUBS_MAX];
  int before_present;
  int before_vote[2];
  int state[2];
};

msl_frame_float_t *msl_frame_float_create(int p) {
  msl_frame_float_t *model = (msl_frame_float_t *)calloc(1, sizeof(*model));
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  msl_frame_sequences(&model->seq);
  return model;
}

void msl_frame_float_destroy(msl_frame_float_t *model) { free(model); }

static int frmf_quadrant(int sign_re, int sign_im) { return 2 * sign_im + (sign_re ^ sign_im); }

/* Raw quadrant of every pilot of a block, a zero part counting as positive */
static void frmf_votes(const msl_frame_float_t *model, int tag, const double *x, const double *y,
                       int votes[2][FRMF_SUBS_MAX]) {
  int bidx = (tag >> MSL_TAG_BIDX_LSB) & ((1 << MSL_W_BIDX) - 1);
  int pol, j;
  for (pol = 0; pol < 2; pol++) {
    const double *bus = pol ? y : x;
    for (j = 0; j < model->geom.sub_blocks; j++) {
      int k = (bidx * model->geom.sub_blocks + j) % (MSL_SF_LEN / MSL_SUB_LEN);
      int ref = frmf_quadrant(model->seq.pilot_re[pol][k] < 0, model->seq.pilot_im[pol][k] < 0);
      int got = frmf_quadrant(bus[2 * MSL_SUB_LEN * j] < 0, bus[2 * MSL_SUB_LEN * j + 1] < 0);
      votes[pol][j] = (got - ref + 4) & 3;
    }
  }
}

static void frmf_rotate(double *re, double *im, int quarter) {
  double i = *re, q = *im;
  switch (quarter & 3) {
    case 1:
      *re = q;
      *im = -i;
      break;
    case 2:
      *re = -i;
      *im = -q;
      break;
    case 3:
      *re = -q;
      *im = i;
      break;
    default:
      break;
  }
}

int msl_frame_float_block(msl_frame_float_t *model, int tag, const double *x, const double *y,
                          double *x_out, double *y_out, int *tag_out) {
  int p = model->geom.p, subs = model->geom.sub_blocks;
  int aligned = (tag >> MSL_TAG_ALIGNED) & 1;
  int held_aligned = (model->held_tag >> MSL_TAG_ALIGNED) & 1;
  int votes[2][FRMF_SUBS_MAX];
  int was_held = model->held;
  int pol, j, lane;

  if (aligned) frmf_votes(model, tag, x, y, votes);

  /* Correct the held block with votes from its neighbours */
  if (was_held) {
    memcpy(x_out, model->held_x, 2 * p * sizeof(double));
    memcpy(y_out, model->held_y, 2 * p * sizeof(double));
    *tag_out = model->held_tag;
    for (pol = 0; pol < 2 && held_aligned; pol++) {
      double *bus = pol ? y_out : x_out;
      for (j = 0; j < subs; j++) {
        int vote = model->held_vote[pol][j];
        int has_before = j > 0 || model->before_present;
        int before = j > 0 ? model->held_vote[pol][j - 1] : model->before_vote[pol];
        int has_after = j < subs - 1 || aligned;
        int after = j < subs - 1 ? model->held_vote[pol][j + 1] : (aligned ? votes[pol][0] : 0);
        if ((has_before && vote == before) || (has_after && vote == after))
          model->state[pol] = vote;
        else if (has_before && has_after && before == after)
          model->state[pol] = before;
        for (lane = MSL_SUB_LEN * j; lane < MSL_SUB_LEN * (j + 1); lane++)
          frmf_rotate(&bus[2 * lane], &bus[2 * lane + 1], model->state[pol]);
      }
    }
    model->before_present = held_aligned;
    if (held_aligned) {
      model->before_vote[0] = model->held_vote[0][subs - 1];
      model->before_vote[1] = model->held_vote[1][subs - 1];
    }
  }

  /* Hold the new block for one call */
  model->held = 1;
  model->held_tag = tag;
  memcpy(model->held_x, x, 2 * p * sizeof(double));
  memcpy(model->held_y, y, 2 * p * sizeof(double));
  if (aligned) memcpy(model->held_vote, votes, sizeof(votes));
  return was_held;
}
