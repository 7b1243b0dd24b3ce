/* Soft demapper model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"
#include "msl_model_dpi.h"

#define DMP_LATENCY 10
#define DMP_LINE (DMP_LATENCY - 1)

typedef struct {
  int valid;
  uint32_t tdata[MSL_TDATA_WORDS_MAX];
  uint32_t tuser[MSL_TUSER_WORDS_MAX];
  int tlast;
} dmp_beat_t;

struct msl_demap_model {
  msl_geom_t geom;
  int w_tdata_words;
  int tuser_fmt_lsb;
  int tuser_bidx_lsb;
  int tuser_sfs;
  int tuser_gap;
  int fmt;
  int scale[4];
  uint32_t label[MSL_CFG_WORDS];
  dmp_beat_t line[DMP_LINE];
  int line_pos;
  dmp_beat_t out;
  int drop;
  int gap_pending;
};

static const int dmp_grid[4] = {MSL_GRID_QPSK, MSL_GRID_QAM16, MSL_GRID_QAM32, MSL_GRID_QAM64};
static const int dmp_bits[4] = {2, 4, 5, 6};
static const int dmp_label_ofs[4] = {MSL_LBL_QPSK_OFS, MSL_LBL_QAM16_OFS, MSL_LBL_QAM32_OFS,
                                     MSL_LBL_QAM64_OFS};

int msl_constellation_size(int fmt) {
  static const int size[4] = {4, 16, 32, 64};
  return size[fmt & 3];
}

/* Scan rows from the most negative v, points from the most negative u */
void msl_constellation_point(int fmt, int index, int *re, int *im) {
  fmt &= 3;
  if (fmt == MSL_FMT_QAM32) {
    int n = 0;
    int v, u;
    for (v = -5; v <= 5; v += 2) {
      for (u = -5; u <= 5; u += 2) {
        if ((u == 5 || u == -5) && (v == 5 || v == -5)) continue;
        if (n == index) {
          *re = u;
          *im = v;
          return;
        }
        n++;
      }
    }
    *re = 0;
    *im = 0;
    return;
  }
  {
    int m = (fmt == MSL_FMT_QPSK) ? 2 : (fmt == MSL_FMT_QAM16) ? 4 : 8;
    *re = 2 * (index % m) - (m - 1);
    *im = 2 * (index / m) - (m - 1);
  }
}

static void set_bits(uint32_t *words, int lsb, int width, uint32_t value) {
  msl_cfg_set_field(words, lsb, width, value);
}

msl_demap_model_t *msl_demap_create(int p) {
  msl_demap_model_t *model = (msl_demap_model_t *)calloc(1, sizeof(*model));
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  model->w_tdata_words = (2 * p * model->geom.llr_slots * MSL_W_LLR) / 32;
  model->tuser_fmt_lsb = 2 * p;
  model->tuser_bidx_lsb = model->tuser_fmt_lsb + 2;
  model->tuser_sfs = model->tuser_bidx_lsb + MSL_W_BIDX;
  model->tuser_gap = model->tuser_sfs + 1;
  return model;
}

void msl_demap_destroy(msl_demap_model_t *model) { free(model); }

static void demap_reset(msl_demap_model_t *model) {
  model->fmt = 0;
  memset(model->scale, 0, sizeof(model->scale));
  memset(model->label, 0, sizeof(model->label));
  memset(model->line, 0, sizeof(model->line));
  memset(&model->out, 0, sizeof(model->out));
  model->line_pos = 0;
  model->drop = 0;
  model->gap_pending = 0;
}

void msl_demap_peek(const msl_demap_model_t *model, int rst_n, msl_demap_out_t *out) {
  memset(out, 0, sizeof(*out));
  if (!rst_n) return;
  out->m_axis_tvalid = model->out.valid;
  memcpy(out->m_axis_tdata, model->out.tdata, sizeof(out->m_axis_tdata));
  memcpy(out->m_axis_tuser, model->out.tuser, sizeof(out->m_axis_tuser));
  out->m_axis_tlast = model->out.tlast;
  out->dmp_drop = model->drop;
}

/* Max-log LLRs of one symbol into its slots */
static void demap_symbol(const msl_demap_model_t *model, int yi, int yq, int slot,
                         uint32_t *tdata) {
  int fmt = model->fmt;
  int bits = dmp_bits[fmt];
  int grid = dmp_grid[fmt];
  int points = ((model->geom.fmt_support >> fmt) & 1) ? msl_constellation_size(fmt) : 0;
  int min1[6], min0[6];
  int n, i;

  for (i = 0; i < 6; i++) {
    min1[i] = 32767;
    min0[i] = 32767;
  }

  /* Minimum metric per label bit value */
  for (n = 0; n < points; n++) {
    int u, v, metric;
    uint32_t label = msl_cfg_field(model->label, dmp_label_ofs[fmt] + bits * n, bits);
    msl_constellation_point(fmt, n, &u, &v);
    metric = grid * (u * u + v * v) - 2 * u * yi - 2 * v * yq;
    for (i = 0; i < bits; i++) {
      if ((label >> i) & 1) {
        if (metric < min1[i]) min1[i] = metric;
      } else {
        if (metric < min0[i]) min0[i] = metric;
      }
    }
  }

  /* Scale, round half up, saturate to +-7 */
  for (i = 0; i < model->geom.llr_slots; i++) {
    int llr = 0;
    if (i < bits) {
      long long delta = (long long)min1[i] - min0[i];
      long long scaled = (delta * model->scale[fmt] + 512) >> 10;
      if (scaled > 7) scaled = 7;
      if (scaled < -7) scaled = -7;
      llr = (int)scaled;
    }
    set_bits(tdata, (slot * model->geom.llr_slots + i) * MSL_W_LLR, MSL_W_LLR,
             (uint32_t)llr & 0xf);
  }
}

static void demap_block(const msl_demap_model_t *model, const msl_demap_in_t *in,
                        dmp_beat_t *beat) {
  int p = model->geom.p;
  int tag = in->frm_tag;
  int bidx = (tag >> MSL_TAG_BIDX_LSB) & ((1 << MSL_W_BIDX) - 1);
  int aligned = (tag >> MSL_TAG_ALIGNED) & 1;
  int lane, pol;

  memset(beat, 0, sizeof(*beat));
  beat->valid = in->seq_llr_en && ((tag >> MSL_TAG_VALID) & 1) && ((tag >> MSL_TAG_ALIGNED) & 1);
  beat->tlast = (bidx == model->geom.blocks_per_sf - 1);

  /* Symbols interleaved X then Y per lane */
  for (lane = 0; lane < p; lane++) {
    int payload = aligned && (lane % MSL_SUB_LEN) != 0 && bidx * p + lane >= MSL_SYNC_LEN;
    for (pol = 0; pol < 2; pol++) {
      const int *bus = pol ? in->frm_y : in->frm_x;
      int slot = 2 * lane + pol;
      demap_symbol(model, bus[2 * lane], bus[2 * lane + 1], slot, beat->tdata);
      if (payload) set_bits(beat->tuser, slot, 1, 1);
    }
  }

  set_bits(beat->tuser, model->tuser_fmt_lsb, 2, (uint32_t)model->fmt);
  set_bits(beat->tuser, model->tuser_bidx_lsb, MSL_W_BIDX, (uint32_t)bidx);
  set_bits(beat->tuser, model->tuser_sfs, 1, (uint32_t)((tag >> MSL_TAG_SFS) & 1));
}

void msl_demap_step(msl_demap_model_t *model, const msl_demap_in_t *in, msl_demap_out_t *out) {
  dmp_beat_t arriving;
  int held;

  msl_demap_peek(model, in->rst_n, out);
  if (!in->rst_n) {
    demap_reset(model);
    return;
  }

  /* Output stage, fed by the block that entered DMP_LINE cycles ago */
  arriving = model->line[model->line_pos];
  held = model->out.valid && !in->m_axis_tready;
  model->drop = held && arriving.valid;
  if (held) {
    if (arriving.valid) model->gap_pending = 1;
  } else if (arriving.valid) {
    model->out = arriving;
    set_bits(model->out.tuser, model->tuser_gap, 1, (uint32_t)model->gap_pending);
    model->gap_pending = 0;
  } else {
    model->out.valid = 0;
  }

  /* Settings switch with the commit block */
  if ((in->frm_tag >> MSL_TAG_COMMIT) & 1) {
    int f;
    model->fmt = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_FMT_LSB, 2);
    for (f = 0; f < 4; f++)
      model->scale[f] = (int)msl_cfg_field(in->reg_stg_cfg, MSL_CFG_DMP_SCALE_LSB + 6 * f, 6);
    memset(model->label, 0, sizeof(model->label));
    for (f = 0; f < MSL_W_DMP_LABEL; f += 8)
      msl_cfg_set_field(model->label, f, 8,
                        msl_cfg_field(in->reg_stg_cfg, MSL_CFG_DMP_LABEL_LSB + f, 8));
  }

  /* Input block into the pipeline */
  demap_block(model, in, &model->line[model->line_pos]);
  model->line_pos = (model->line_pos + 1) % DMP_LINE;
}

/* DPI */
#ifdef __cplusplus
extern "C" {
#endif

void *msl_demap_model_new(int p) { return msl_demap_create(p); }

void msl_demap_model_step(void *handle, int rst_n, const svOpenArrayHandle frm_x,
                          const svOpenArrayHandle frm_y, int frm_tag,
                          const svBitVecVal *reg_stg_cfg, int seq_llr_en, int m_axis_tready,
                          int *m_axis_tvalid, const svOpenArrayHandle m_axis_tdata,
                          const svOpenArrayHandle m_axis_tuser, int *m_axis_tlast,
                          int *dmp_drop) {
  msl_demap_model_t *model = (msl_demap_model_t *)handle;
  msl_demap_in_t in;
  msl_demap_out_t out;
  int p = model->geom.p;

  in.rst_n = rst_n;
  msl_dpi_get_ints(frm_x, in.frm_x, 2 * p);
  msl_dpi_get_ints(frm_y, in.frm_y, 2 * p);
  in.frm_tag = frm_tag;
  msl_dpi_get_cfg(reg_stg_cfg, in.reg_stg_cfg);
  in.seq_llr_en = seq_llr_en;
  in.m_axis_tready = m_axis_tready;
  msl_demap_step(model, &in, &out);
  *m_axis_tvalid = out.m_axis_tvalid;
  msl_dpi_put_ints(m_axis_tdata, (const int *)out.m_axis_tdata, model->w_tdata_words);
  msl_dpi_put_ints(m_axis_tuser, (const int *)out.m_axis_tuser, MSL_TUSER_WORDS_MAX);
  *m_axis_tlast = out.m_axis_tlast;
  *dmp_drop = out.dmp_drop;
}

#ifdef __cplusplus
}
#endif
