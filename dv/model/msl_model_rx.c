/* Chained receiver model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"
#include "msl_model_dpi.h"

/* Saturation flag beside the data, from the ingest output to the frequency input */
#define RX_SAT_RING 128
#define RX_SAT_STRETCH 8
#define RX_SAT_LEAD 1
#define RX_L_TIM 9
#define RX_L_EQ 8

/* Bind the unit models weakly, so a tree in which a unit model is still
   missing links and the chain reports itself unavailable at run time. */
#pragma weak msl_ctrl_create
#pragma weak msl_ctrl_destroy
#pragma weak msl_ctrl_step
#pragma weak msl_ctrl_peek
#pragma weak msl_reset_sync_init
#pragma weak msl_reset_sync_step
#pragma weak msl_ingest_create
#pragma weak msl_ingest_destroy
#pragma weak msl_ingest_step
#pragma weak msl_ingest_peek
#pragma weak msl_timing_create
#pragma weak msl_timing_destroy
#pragma weak msl_timing_step
#pragma weak msl_timing_peek
#pragma weak msl_cdc_create
#pragma weak msl_cdc_destroy
#pragma weak msl_cdc_step
#pragma weak msl_cdc_peek
#pragma weak msl_equalizer_create
#pragma weak msl_equalizer_destroy
#pragma weak msl_equalizer_step
#pragma weak msl_equalizer_peek
#pragma weak msl_freq_create
#pragma weak msl_freq_destroy
#pragma weak msl_freq_step
#pragma weak msl_freq_peek
#pragma weak msl_freq_loop_state
#pragma weak msl_cpr_create
#pragma weak msl_cpr_destroy
#pragma weak msl_cpr_step
#pragma weak msl_cpr_peek
#pragma weak msl_frame_create
#pragma weak msl_frame_destroy
#pragma weak msl_frame_step
#pragma weak msl_frame_peek
#pragma weak msl_demap_create
#pragma weak msl_demap_destroy
#pragma weak msl_demap_step
#pragma weak msl_demap_peek

/* Check that every unit model is linked in */
static int msl_rx_units_linked(void) {
  return msl_ctrl_create && msl_ctrl_destroy && msl_ctrl_step && msl_ctrl_peek &&
         msl_reset_sync_init && msl_reset_sync_step && msl_ingest_create && msl_ingest_destroy &&
         msl_ingest_step && msl_ingest_peek && msl_timing_create && msl_timing_destroy &&
         msl_timing_step && msl_timing_peek && msl_cdc_create && msl_cdc_destroy && msl_cdc_step &&
         msl_cdc_peek && msl_equalizer_create && msl_equalizer_destroy && msl_equalizer_step &&
         msl_equalizer_peek && msl_freq_create && msl_freq_destroy && msl_freq_step &&
         msl_freq_peek && msl_freq_loop_state && msl_cpr_create && msl_cpr_destroy && msl_cpr_step && msl_cpr_peek &&
         msl_frame_create && msl_frame_destroy && msl_frame_step && msl_frame_peek &&
         msl_demap_create && msl_demap_destroy && msl_demap_step && msl_demap_peek;
}

struct msl_rx_model {
  msl_geom_t geom;
  msl_reset_sync_t core_reset;
  msl_reset_sync_t bus_reset;
  msl_ctrl_model_t *ctrl;
  msl_ingest_model_t *ingest;
  msl_timing_model_t *timing;
  msl_cdc_model_t *cdc;
  msl_equalizer_model_t *equalizer;
  msl_freq_model_t *freq;
  msl_cpr_model_t *cpr;
  msl_frame_model_t *frame;
  msl_demap_model_t *demap;
  msl_rx_probe_t probe;
  msl_ctrl_in_t ctrl_in;
  msl_ingest_in_t ingest_in;
  msl_timing_in_t timing_in;
  msl_cdc_in_t cdc_in;
  msl_equalizer_in_t equalizer_in;
  msl_freq_in_t freq_in;
  msl_cpr_in_t cpr_in;
  msl_frame_in_t frame_in;
  msl_demap_in_t demap_in;
  msl_rx_hook_t hook;
  void *hook_context;
  unsigned char sat_line[RX_SAT_RING];
  long long cycle;
};

msl_rx_model_t *msl_rx_create(int p) {
  msl_rx_model_t *model;
  if (!msl_rx_units_linked()) return NULL;
  model = (msl_rx_model_t *)calloc(1, sizeof(*model));
  if (!model || msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  msl_reset_sync_init(&model->core_reset);
  msl_reset_sync_init(&model->bus_reset);
  model->ctrl = msl_ctrl_create(p);
  model->ingest = msl_ingest_create(p);
  model->timing = msl_timing_create(p);
  model->cdc = msl_cdc_create(p);
  model->equalizer = msl_equalizer_create(p);
  model->freq = msl_freq_create(p);
  model->cpr = msl_cpr_create(p);
  model->frame = msl_frame_create(p);
  model->demap = msl_demap_create(p);
  if (!model->ctrl || !model->ingest || !model->timing || !model->cdc || !model->equalizer ||
      !model->freq || !model->cpr || !model->frame || !model->demap) {
    msl_rx_destroy(model);
    return NULL;
  }
  return model;
}

void msl_rx_destroy(msl_rx_model_t *model) {
  if (!model) return;
  if (model->ctrl) msl_ctrl_destroy(model->ctrl);
  if (model->ingest) msl_ingest_destroy(model->ingest);
  if (model->timing) msl_timing_destroy(model->timing);
  if (model->cdc) msl_cdc_destroy(model->cdc);
  if (model->equalizer) msl_equalizer_destroy(model->equalizer);
  if (model->freq) msl_freq_destroy(model->freq);
  if (model->cpr) msl_cpr_destroy(model->cpr);
  if (model->frame) msl_frame_destroy(model->frame);
  if (model->demap) msl_demap_destroy(model->demap);
  free(model);
}

const msl_rx_probe_t *msl_rx_probe(const msl_rx_model_t *model) { return &model->probe; }

void msl_rx_set_hook(msl_rx_model_t *model, msl_rx_hook_t hook, void *context) {
  model->hook = hook;
  model->hook_context = context;
}

static void msl_rx_call_hook(msl_rx_model_t *model, int routed) {
  msl_rx_ports_t ports;
  if (!model->hook) return;
  ports.now = &model->probe;
  ports.ingest = &model->ingest_in;
  ports.timing = &model->timing_in;
  ports.cdc = &model->cdc_in;
  ports.equalizer = &model->equalizer_in;
  ports.freq = &model->freq_in;
  ports.cpr = &model->cpr_in;
  ports.frame = &model->frame_in;
  ports.demap = &model->demap_in;
  model->hook(model->hook_context, routed, &ports);
}

/* Saturation flag of the block on the frequency input, any flag of the ingest output from
   L_SAT + 6 cycles back to L_SAT - 1 cycles back */
static int rx_sat_eq(const msl_rx_model_t *model) {
  int latency = RX_L_TIM + 6 * model->geom.log2_nfft + 5 + RX_L_EQ;
  int k;
  for (k = 0; k < RX_SAT_STRETCH; k++) {
    long long back = latency - RX_SAT_LEAD + k;
    if (back <= model->cycle && model->sat_line[(model->cycle - back) % RX_SAT_RING]) return 1;
  }
  return 0;
}

void msl_rx_step(msl_rx_model_t *model, const msl_rx_in_t *in, msl_rx_out_t *out) {
  msl_rx_probe_t *now = &model->probe;
  int s = model->geom.s;
  int p = model->geom.p;
  int core_rst_n, core_iso, bus_rst_n, bus_iso;

  /* Advance the reset wrappers, whose outputs are flops */
  msl_reset_sync_step(&model->core_reset, in->rst_n, &core_rst_n, &core_iso);
  msl_reset_sync_step(&model->bus_reset, in->apb_rst_n, &bus_rst_n, &bus_iso);

  /* Collect every unit output of this cycle */
  msl_ctrl_peek(model->ctrl, core_rst_n, bus_rst_n, &now->ctrl);
  msl_ingest_peek(model->ingest, core_rst_n, &now->ingest);
  msl_timing_peek(model->timing, core_rst_n, &now->timing);
  msl_cdc_peek(model->cdc, core_rst_n, &now->cdc);
  msl_equalizer_peek(model->equalizer, core_rst_n, &now->equalizer);
  msl_freq_peek(model->freq, core_rst_n, &now->freq);
  msl_cpr_peek(model->cpr, core_rst_n, &now->cpr);
  msl_frame_peek(model->frame, core_rst_n, &now->frame);
  msl_demap_peek(model->demap, core_rst_n, &now->demap);
  msl_rx_call_hook(model, 0);

  /* Record the saturation flag, cleared with the core group */
  if (!core_rst_n) memset(model->sat_line, 0, sizeof(model->sat_line));
  model->sat_line[model->cycle % RX_SAT_RING] = now->ingest.ing_sat != 0;

  /* Control plane */
  {
    msl_ctrl_in_t *c = &model->ctrl_in;
    c->core_rst_n = core_rst_n;
    c->core_iso = core_iso;
    c->bus_rst_n = bus_rst_n;
    c->bus_iso = bus_iso;
    c->psel = in->psel;
    c->penable = in->penable;
    c->pwrite = in->pwrite;
    c->paddr = in->paddr;
    c->pwdata = in->pwdata;
    c->pstrb = in->pstrb;
    c->pprot = in->pprot;
    c->ing_valid = now->ingest.ing_valid;
    c->ing_sat = now->ingest.ing_sat;
    c->tim_range_err = now->timing.tim_range_err;
    c->tim_status = now->timing.tim_status;
    c->cdc_bank_active = now->cdc.cdc_bank_active;
    c->eq_tap_rdata = now->equalizer.eq_tap_rdata;
    c->frq_est = now->freq.frq_est;
    c->cpr_evm_err_x = now->cpr.cpr_evm_err_x;
    c->cpr_evm_err_y = now->cpr.cpr_evm_err_y;
    c->cpr_evm_ref_x = now->cpr.cpr_evm_ref_x;
    c->cpr_evm_ref_y = now->cpr.cpr_evm_ref_y;
    c->cpr_evm_valid = now->cpr.cpr_evm_valid;
    c->cpr_phase_x = now->cpr.cpr_phase_x;
    c->cpr_phase_y = now->cpr.cpr_phase_y;
    c->frm_found = now->frame.frm_found;
    c->frm_offset = now->frame.frm_offset;
    c->frm_sf_bidx = now->frame.frm_sf_bidx;
    c->frm_swap = now->frame.frm_swap;
    c->frm_locked = now->frame.frm_locked;
    c->frm_lost = now->frame.frm_lost;
    c->frm_slip_count = now->frame.frm_slip_count;
    c->frm_align_step = now->frame.frm_align_step;
    c->frm_align_dir = now->frame.frm_align_dir;
    c->frm_pilot_err = now->frame.frm_pilot_err;
    c->frm_pilot_valid = now->frame.frm_pilot_valid;
    c->frm_pevm_corr_x = now->frame.frm_pevm_corr_x;
    c->frm_pevm_corr_y = now->frame.frm_pevm_corr_y;
    c->frm_pevm_pow_x = now->frame.frm_pevm_pow_x;
    c->frm_pevm_pow_y = now->frame.frm_pevm_pow_y;
    c->frm_pevm_valid = now->frame.frm_pevm_valid;
    c->dmp_drop = now->demap.dmp_drop;
  }

  /* Ingest */
  {
    msl_ingest_in_t *u = &model->ingest_in;
    u->rst_n = core_rst_n;
    memcpy(u->adc_xi, in->adc_xi, sizeof(int) * s);
    memcpy(u->adc_xq, in->adc_xq, sizeof(int) * s);
    memcpy(u->adc_yi, in->adc_yi, sizeof(int) * s);
    memcpy(u->adc_yq, in->adc_yq, sizeof(int) * s);
    u->adc_valid = in->adc_valid;
    memcpy(u->reg_stg_cfg, now->ctrl.reg_stg_cfg, sizeof(u->reg_stg_cfg));
    u->seq_ing_apply = now->ctrl.seq_ing_apply;
  }

  /* Timing */
  {
    msl_timing_in_t *u = &model->timing_in;
    u->rst_n = core_rst_n;
    memcpy(u->ing_x, now->ingest.ing_x, sizeof(int) * 2 * s);
    memcpy(u->ing_y, now->ingest.ing_y, sizeof(int) * 2 * s);
    u->ing_valid = now->ingest.ing_valid;
    memcpy(u->reg_stg_cfg, now->ctrl.reg_stg_cfg, sizeof(u->reg_stg_cfg));
    u->seq_tim_apply = now->ctrl.seq_tim_apply;
    u->seq_tag = now->ctrl.seq_tag;
    u->seq_tim_loop_en = now->ctrl.seq_tim_loop_en;
    u->seq_delay_adj = now->ctrl.seq_delay_adj;
    u->seq_delay_adj_en = now->ctrl.seq_delay_adj_en;
    u->reg_tim_delay = now->ctrl.reg_tim_delay;
    u->reg_tim_phase = now->ctrl.reg_tim_phase;
    u->reg_tim_load = now->ctrl.reg_tim_load;
    u->cdc_ted = now->cdc.cdc_ted;
    u->cdc_ted_valid = now->cdc.cdc_ted_valid;
  }

  /* Dispersion compensation */
  {
    msl_cdc_in_t *u = &model->cdc_in;
    u->rst_n = core_rst_n;
    memcpy(u->tim_x, now->timing.tim_x, sizeof(int) * 2 * s);
    memcpy(u->tim_y, now->timing.tim_y, sizeof(int) * 2 * s);
    u->tim_tag = now->timing.tim_tag;
    memcpy(u->reg_stg_cfg, now->ctrl.reg_stg_cfg, sizeof(u->reg_stg_cfg));
    u->reg_cd_wr_en = now->ctrl.reg_cd_wr_en;
    u->reg_cd_wr_bank = now->ctrl.reg_cd_wr_bank;
    u->reg_cd_wr_addr = now->ctrl.reg_cd_wr_addr;
    u->reg_cd_wr_data = now->ctrl.reg_cd_wr_data;
  }

  /* Equalizer */
  {
    msl_equalizer_in_t *u = &model->equalizer_in;
    u->rst_n = core_rst_n;
    memcpy(u->cdc_x, now->cdc.cdc_x, sizeof(int) * 2 * s);
    memcpy(u->cdc_y, now->cdc.cdc_y, sizeof(int) * 2 * s);
    u->cdc_tag = now->cdc.cdc_tag;
    memcpy(u->reg_stg_cfg, now->ctrl.reg_stg_cfg, sizeof(u->reg_stg_cfg));
    u->seq_eq_mode = now->ctrl.seq_eq_mode;
    u->seq_eq_init = now->ctrl.seq_eq_init;
    u->seq_eq_swap = now->ctrl.seq_eq_swap;
    memcpy(u->cpr_err_x, now->cpr.cpr_err_x, sizeof(u->cpr_err_x));
    memcpy(u->cpr_err_y, now->cpr.cpr_err_y, sizeof(u->cpr_err_y));
    u->cpr_err_valid = now->cpr.cpr_err_valid;
    u->reg_eq_snap = now->ctrl.reg_eq_snap;
    u->reg_eq_tap_addr = now->ctrl.reg_eq_tap_addr;
  }

  /* Frequency offset */
  {
    msl_freq_in_t *u = &model->freq_in;
    u->rst_n = core_rst_n;
    memcpy(u->eq_x, now->equalizer.eq_x, sizeof(int) * 2 * p);
    memcpy(u->eq_y, now->equalizer.eq_y, sizeof(int) * 2 * p);
    u->eq_tag = now->equalizer.eq_tag;
    u->ing_sat_eq = rx_sat_eq(model);
    memcpy(u->reg_stg_cfg, now->ctrl.reg_stg_cfg, sizeof(u->reg_stg_cfg));
    u->seq_frq_mode = now->ctrl.seq_frq_mode;
  }

  /* Carrier phase */
  {
    msl_cpr_in_t *u = &model->cpr_in;
    u->rst_n = core_rst_n;
    memcpy(u->frq_x, now->freq.frq_x, sizeof(int) * 2 * p);
    memcpy(u->frq_y, now->freq.frq_y, sizeof(int) * 2 * p);
    u->frq_tag = now->freq.frq_tag;
    memcpy(u->frq_ph, now->freq.frq_ph, sizeof(u->frq_ph));
    memcpy(u->reg_stg_cfg, now->ctrl.reg_stg_cfg, sizeof(u->reg_stg_cfg));
  }

  /* Frame */
  {
    msl_frame_in_t *u = &model->frame_in;
    u->rst_n = core_rst_n;
    memcpy(u->cpr_x, now->cpr.cpr_x, sizeof(int) * 2 * p);
    memcpy(u->cpr_y, now->cpr.cpr_y, sizeof(int) * 2 * p);
    u->cpr_tag = now->cpr.cpr_tag;
    u->seq_frm_search = now->ctrl.seq_frm_search;
    u->reg_frm_loss_n = now->ctrl.reg_frm_loss_n;
  }

  /* Demapper */
  {
    msl_demap_in_t *u = &model->demap_in;
    u->rst_n = core_rst_n;
    memcpy(u->frm_x, now->frame.frm_x, sizeof(int) * 2 * p);
    memcpy(u->frm_y, now->frame.frm_y, sizeof(int) * 2 * p);
    u->frm_tag = now->frame.frm_tag;
    memcpy(u->reg_stg_cfg, now->ctrl.reg_stg_cfg, sizeof(u->reg_stg_cfg));
    u->seq_llr_en = now->ctrl.seq_llr_en;
    u->m_axis_tready = in->m_axis_tready;
  }
  msl_rx_call_hook(model, 1);

  /* Clock every unit, outputs already collected */
  {
    msl_ctrl_out_t ctrl_out;
    msl_ingest_out_t ingest_out;
    msl_timing_out_t timing_out;
    msl_cdc_out_t cdc_out;
    msl_equalizer_out_t equalizer_out;
    msl_freq_out_t freq_out;
    msl_cpr_out_t cpr_out;
    msl_frame_out_t frame_out;
    msl_demap_out_t demap_out;
    msl_ctrl_step(model->ctrl, &model->ctrl_in, &ctrl_out);
    msl_ingest_step(model->ingest, &model->ingest_in, &ingest_out);
    msl_timing_step(model->timing, &model->timing_in, &timing_out);
    msl_cdc_step(model->cdc, &model->cdc_in, &cdc_out);
    msl_equalizer_step(model->equalizer, &model->equalizer_in, &equalizer_out);
    msl_freq_step(model->freq, &model->freq_in, &freq_out);
    msl_cpr_step(model->cpr, &model->cpr_in, &cpr_out);
    msl_frame_step(model->frame, &model->frame_in, &frame_out);
    msl_demap_step(model->demap, &model->demap_in, &demap_out);
  }
  model->cycle++;

  /* Top-level outputs */
  out->synth_freq_corr = now->timing.tim_freq_corr;
  out->m_axis_tvalid = now->demap.m_axis_tvalid;
  memcpy(out->m_axis_tdata, now->demap.m_axis_tdata, sizeof(out->m_axis_tdata));
  memcpy(out->m_axis_tuser, now->demap.m_axis_tuser, sizeof(out->m_axis_tuser));
  out->m_axis_tlast = now->demap.m_axis_tlast;
  out->prdata = now->ctrl.prdata;
  out->pready = now->ctrl.pready;
  out->pslverr = now->ctrl.pslverr;
  out->irq = now->ctrl.irq;
}

/* Unit boundary fields of the chain, in the order of the testbench probes */
enum {
  RX_ING_X,
  RX_ING_Y,
  RX_ING_CTRL,
  RX_TIM_X,
  RX_TIM_Y,
  RX_TIM_CTRL,
  RX_CDC_X,
  RX_CDC_Y,
  RX_CDC_CTRL,
  RX_EQ_X,
  RX_EQ_Y,
  RX_EQ_CTRL,
  RX_FRQ_X,
  RX_FRQ_Y,
  RX_FRQ_CTRL,
  RX_CPR_X,
  RX_CPR_Y,
  RX_CPR_CTRL,
  RX_CPR_ERR,
  RX_CPR_EVM,
  RX_FRM_X,
  RX_FRM_Y,
  RX_FRM_CTRL,
  RX_SEQ,
  RX_STG_CFG,
  RX_DMP_DROP
};

static int bits_of(long long value, int width) {
  return (int)(width >= 32 ? (uint32_t)value : ((uint32_t)value & ((1u << width) - 1u)));
}

/* Copy one probe field into values, returning the number of entries */
int msl_rx_probe_field(const msl_rx_model_t *model, int field, int *values) {
  const msl_rx_probe_t *now = &model->probe;
  const msl_geom_t *g = &model->geom;
  int s = g->s, p = g->p;
  int n = 0, k;
  switch (field) {
    case RX_ING_X:
      memcpy(values, now->ingest.ing_x, sizeof(int) * 2 * s);
      return 2 * s;
    case RX_ING_Y:
      memcpy(values, now->ingest.ing_y, sizeof(int) * 2 * s);
      return 2 * s;
    case RX_ING_CTRL:
      values[n++] = bits_of(now->ingest.ing_valid, 1);
      values[n++] = bits_of(now->ingest.ing_sat, 4);
      return n;
    case RX_TIM_X:
      memcpy(values, now->timing.tim_x, sizeof(int) * 2 * s);
      return 2 * s;
    case RX_TIM_Y:
      memcpy(values, now->timing.tim_y, sizeof(int) * 2 * s);
      return 2 * s;
    case RX_TIM_CTRL:
      values[n++] = bits_of(now->timing.tim_tag, MSL_W_TAG);
      values[n++] = bits_of(now->timing.tim_freq_corr, MSL_W_FCORR);
      values[n++] = bits_of(now->timing.tim_range_err, 1);
      values[n++] = bits_of(now->timing.tim_status, 32);
      return n;
    case RX_CDC_X:
      memcpy(values, now->cdc.cdc_x, sizeof(int) * 2 * s);
      return 2 * s;
    case RX_CDC_Y:
      memcpy(values, now->cdc.cdc_y, sizeof(int) * 2 * s);
      return 2 * s;
    case RX_CDC_CTRL:
      values[n++] = bits_of(now->cdc.cdc_tag, MSL_W_TAG);
      values[n++] = bits_of(now->cdc.cdc_ted, MSL_W_TED);
      values[n++] = bits_of(now->cdc.cdc_ted_valid, 1);
      values[n++] = bits_of(now->cdc.cdc_bank_active, 1);
      return n;
    case RX_EQ_X:
      memcpy(values, now->equalizer.eq_x, sizeof(int) * 2 * p);
      return 2 * p;
    case RX_EQ_Y:
      memcpy(values, now->equalizer.eq_y, sizeof(int) * 2 * p);
      return 2 * p;
    case RX_EQ_CTRL:
      values[n++] = bits_of(now->equalizer.eq_tag, MSL_W_TAG);
      values[n++] = bits_of(now->equalizer.eq_tap_rdata, 32);
      return n;
    case RX_FRQ_X:
      memcpy(values, now->freq.frq_x, sizeof(int) * 2 * p);
      return 2 * p;
    case RX_FRQ_Y:
      memcpy(values, now->freq.frq_y, sizeof(int) * 2 * p);
      return 2 * p;
    case RX_FRQ_CTRL:
      values[n++] = bits_of(now->freq.frq_tag, MSL_W_TAG);
      values[n++] = bits_of(now->freq.frq_est, 32);
      for (k = 0; k < MSL_G; k++) values[n++] = bits_of(now->freq.frq_ph[k], MSL_W_PH);
      return n;
    case RX_CPR_X:
      memcpy(values, now->cpr.cpr_x, sizeof(int) * 2 * p);
      return 2 * p;
    case RX_CPR_Y:
      memcpy(values, now->cpr.cpr_y, sizeof(int) * 2 * p);
      return 2 * p;
    case RX_CPR_CTRL:
      values[n++] = bits_of(now->cpr.cpr_tag, MSL_W_TAG);
      values[n++] = bits_of(now->cpr.cpr_phase_x, MSL_W_PH);
      values[n++] = bits_of(now->cpr.cpr_phase_y, MSL_W_PH);
      return n;
    case RX_CPR_ERR:
      values[n++] = bits_of(now->cpr.cpr_err_valid, 1);
      for (k = 0; k < 2 * MSL_G; k++) values[n++] = now->cpr.cpr_err_x[k];
      for (k = 0; k < 2 * MSL_G; k++) values[n++] = now->cpr.cpr_err_y[k];
      return n;
    case RX_CPR_EVM:
      values[n++] = bits_of(now->cpr.cpr_evm_valid, 1);
      values[n++] = bits_of(now->cpr.cpr_evm_err_x, 32);
      values[n++] = bits_of(now->cpr.cpr_evm_err_y, 32);
      values[n++] = bits_of(now->cpr.cpr_evm_ref_x, 32);
      values[n++] = bits_of(now->cpr.cpr_evm_ref_y, 32);
      return n;
    case RX_FRM_X:
      memcpy(values, now->frame.frm_x, sizeof(int) * 2 * p);
      return 2 * p;
    case RX_FRM_Y:
      memcpy(values, now->frame.frm_y, sizeof(int) * 2 * p);
      return 2 * p;
    case RX_FRM_CTRL:
      values[n++] = bits_of(now->frame.frm_tag, MSL_W_TAG);
      values[n++] = bits_of(now->frame.frm_found, 1);
      values[n++] = bits_of(now->frame.frm_offset, g->w_lane);
      values[n++] = bits_of(now->frame.frm_sf_bidx, MSL_W_BIDX);
      values[n++] = bits_of(now->frame.frm_swap, 1);
      values[n++] = bits_of(now->frame.frm_locked, 1);
      values[n++] = bits_of(now->frame.frm_lost, 1);
      values[n++] = bits_of(now->frame.frm_slip_count, g->w_slip);
      values[n++] = bits_of(now->frame.frm_align_step, 1);
      values[n++] = bits_of(now->frame.frm_align_dir, 1);
      values[n++] = bits_of(now->frame.frm_pilot_err, 8);
      values[n++] = bits_of(now->frame.frm_pilot_valid, 1);
      return n;
    case RX_SEQ: {
      const msl_ctrl_out_t *c = &now->ctrl;
      values[n++] = bits_of(c->seq_ing_apply, 1);
      values[n++] = bits_of(c->seq_tim_apply, 1);
      values[n++] = bits_of(c->seq_tag, MSL_W_TAG);
      values[n++] = bits_of(c->seq_tim_loop_en, 1);
      values[n++] = bits_of(c->seq_delay_adj, g->w_tdly);
      values[n++] = bits_of(c->seq_delay_adj_en, 1);
      values[n++] = bits_of(c->reg_tim_delay, g->w_tdly);
      values[n++] = bits_of(c->reg_tim_phase, MSL_W_TPH);
      values[n++] = bits_of(c->reg_tim_load, 1);
      values[n++] = bits_of(c->reg_cd_wr_en, 1);
      values[n++] = bits_of(c->reg_cd_wr_bank, 1);
      values[n++] = bits_of(c->reg_cd_wr_addr, g->log2_nfft);
      values[n++] = bits_of(c->reg_cd_wr_data, 32);
      values[n++] = bits_of(c->seq_eq_mode, 2);
      values[n++] = bits_of(c->seq_eq_init, 1);
      values[n++] = bits_of(c->seq_eq_swap, 1);
      values[n++] = bits_of(c->reg_eq_snap, 1);
      values[n++] = bits_of(c->reg_eq_tap_addr, 6);
      values[n++] = bits_of(c->seq_frq_mode, 2);
      values[n++] = bits_of(c->seq_frm_search, 1);
      values[n++] = bits_of(c->reg_frm_loss_n, 4);
      values[n++] = bits_of(c->seq_llr_en, 1);
      return n;
    }
    case RX_STG_CFG:
      for (k = 0; k < MSL_CFG_WORDS; k++) values[n++] = (int)now->ctrl.reg_stg_cfg[k];
      return n;
    case RX_DMP_DROP:
      values[n++] = bits_of(now->demap.dmp_drop, 1);
      return n;
    default:
      return 0;
  }
}

/* DPI */
#ifdef __cplusplus
extern "C" {
#endif

void *msl_rx_model_new(int p) { return msl_rx_create(p); }

void msl_rx_model_step(void *handle, int rst_n, int apb_rst_n, const svOpenArrayHandle adc_xi,
                       const svOpenArrayHandle adc_xq, const svOpenArrayHandle adc_yi,
                       const svOpenArrayHandle adc_yq, int adc_valid, int m_axis_tready,
                       int psel, int penable, int pwrite, int paddr, int pwdata, int pstrb,
                       int pprot, int *synth_freq_corr, int *m_axis_tvalid,
                       const svOpenArrayHandle m_axis_tdata,
                       const svOpenArrayHandle m_axis_tuser, int *m_axis_tlast, int *prdata,
                       int *pready, int *pslverr, int *irq) {
  msl_rx_model_t *model = (msl_rx_model_t *)handle;
  msl_rx_in_t in;
  msl_rx_out_t out;
  int s = model->geom.s;

  memset(&in, 0, sizeof(in));
  in.rst_n = rst_n;
  in.apb_rst_n = apb_rst_n;
  msl_dpi_get_ints(adc_xi, in.adc_xi, s);
  msl_dpi_get_ints(adc_xq, in.adc_xq, s);
  msl_dpi_get_ints(adc_yi, in.adc_yi, s);
  msl_dpi_get_ints(adc_yq, in.adc_yq, s);
  in.adc_valid = adc_valid;
  in.m_axis_tready = m_axis_tready;
  in.psel = psel;
  in.penable = penable;
  in.pwrite = pwrite;
  in.paddr = paddr;
  in.pwdata = (uint32_t)pwdata;
  in.pstrb = pstrb;
  in.pprot = pprot;
  msl_rx_step(model, &in, &out);
  *synth_freq_corr = bits_of(out.synth_freq_corr, MSL_W_FCORR);
  *m_axis_tvalid = out.m_axis_tvalid;
  msl_dpi_put_ints(m_axis_tdata, (const int *)out.m_axis_tdata, MSL_TDATA_WORDS_MAX);
  msl_dpi_put_ints(m_axis_tuser, (const int *)out.m_axis_tuser, MSL_TUSER_WORDS_MAX);
  *m_axis_tlast = out.m_axis_tlast;
  *prdata = (int)out.prdata;
  *pready = out.pready;
  *pslverr = out.pslverr;
  *irq = out.irq;
}

int msl_rx_model_freq_loop(void *handle, const svOpenArrayHandle values) {
  int buffer[16];
  int count = msl_freq_loop_state(((const msl_rx_model_t *)handle)->freq, buffer);
  msl_dpi_put_ints(values, buffer, count);
  return count;
}

int msl_rx_model_probe(void *handle, int field, const svOpenArrayHandle values) {
  int buffer[4 * MSL_S_MAX + 64];
  int count = msl_rx_probe_field((const msl_rx_model_t *)handle, field, buffer);
  msl_dpi_put_ints(values, buffer, count);
  return count;
}

#ifdef __cplusplus
}
#endif
