/* Control unit model */
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"
#include "msl_model_dpi.h"

#define CTRL_ID 0x4D534C01u
#define CTRL_STEP_RESET 0xFFFF0100u
#define CTRL_FRM_LOSS_RESET 4
#define CTRL_TAP_READ_WAIT 4
#define CTRL_VALID_HISTORY 32

enum {
  STEP_IDLE = 0,
  STEP_CD,
  STEP_TIM,
  STEP_CMA,
  STEP_RDE,
  STEP_FRQ,
  STEP_FRAME,
  STEP_ALIGN,
  STEP_TRACK,
  STEP_LOCKED
};

enum {
  IRQ_COMMIT_DONE = 0,
  IRQ_COMMIT_REFUSED,
  IRQ_COMMIT_CANCELLED,
  IRQ_LOCKED,
  IRQ_LOCK_LOST,
  IRQ_TIMEOUT,
  IRQ_SLIP,
  IRQ_ALIGN_STEP,
  IRQ_CD_WRITABLE,
  IRQ_EVM_READY,
  IRQ_DROP,
  IRQ_ADC_SAT
};

enum {
  MON_SAT0 = 0,
  MON_DROP = 4,
  MON_LOCK_LOSS,
  MON_RELOCK,
  MON_SLIP,
  MON_ALIGN,
  MON_TIMEOUT,
  MON_PILOT_ERR,
  MON_PILOT_CNT,
  MON_EVM_COUNT,
  MON_COUNTERS
};

/* One shadow register field and its place on the settings bus */
typedef struct {
  int offset;
  int reg_lsb;
  int width;
  int cfg_lsb;
} ctrl_field_t;

static const ctrl_field_t ctrl_fields[] = {
    {0x100, 0, 2, MSL_CFG_FMT_LSB},          {0x100, 4, 3, MSL_CFG_CPR_A_LSB},
    {0x100, 8, 1, MSL_CFG_CD_BANK_LSB},      {0x104, 0, 4, MSL_CFG_ING_DC_SHIFT_LSB},
    {0x104, 8, 4, MSL_CFG_ING_GS_SHIFT_LSB}, {0x108, 0, 10, MSL_CFG_ING_SKEW_LSB},
    {0x10C, 0, 10, MSL_CFG_ING_SKEW_LSB + 10}, {0x110, 0, 10, MSL_CFG_ING_SKEW_LSB + 20},
    {0x114, 0, 10, MSL_CFG_ING_SKEW_LSB + 30}, {0x118, 0, 5, MSL_CFG_TIM_KP_LSB},
    {0x118, 8, 5, MSL_CFG_TIM_KI_LSB},       {0x11C, 0, 4, MSL_CFG_EQ_MU_CMA_LSB},
    {0x11C, 8, 4, MSL_CFG_EQ_MU_RDE_LSB},    {0x11C, 16, 4, MSL_CFG_EQ_MU_DD_LSB},
    {0x120, 0, 5, MSL_CFG_FRQ_KC_LSB},       {0x120, 8, 5, MSL_CFG_FRQ_KP_LSB},
    {0x120, 16, 5, MSL_CFG_FRQ_KI_LSB},      {0x124, 0, 6, MSL_CFG_DMP_SCALE_LSB},
    {0x124, 8, 6, MSL_CFG_DMP_SCALE_LSB + 6}, {0x124, 16, 6, MSL_CFG_DMP_SCALE_LSB + 12},
    {0x124, 24, 6, MSL_CFG_DMP_SCALE_LSB + 18},
};

#define CTRL_FIELD_COUNT ((int)(sizeof(ctrl_fields) / sizeof(ctrl_fields[0])))

struct msl_ctrl_model {
  msl_geom_t geom;
  int l_ing;
  int l_tim;
  int l_pipe;
  int k_frm;
  int align_min;
  int dp_bidx;

  /* Bus group */
  int req;
  int req_write;
  int req_addr;
  uint32_t req_wdata;
  int req_strb;
  int req_wait;
  int resp_ready;
  uint32_t resp_data;
  int resp_err;

  /* Superframe timer and tag */
  uint32_t sf;
  int bidx;
  int epoch;
  int aligned;
  int valid_history[CTRL_VALID_HISTORY];

  /* Settings */
  uint32_t shadow[MSL_CFG_WORDS];
  uint32_t staging[MSL_CFG_WORDS];

  /* Commit controller */
  int pending;
  uint32_t target;
  uint32_t commit_sf;
  int since_stage;
  int stage_now;
  int refuse;
  int first_lock;
  int prev_writable;

  /* Direct registers and command pulses */
  uint32_t irq_status;
  uint32_t irq_enable;
  uint32_t seq_irq;
  uint32_t seq_step[8];
  int tim_delay;
  int tim_phase;
  int frm_loss;
  int cd_addr;
  int cd_bank;
  int eq_tap_addr;
  uint32_t mon_interval;
  int tim_load;
  int eq_snap;
  int cd_wr_en;
  int cd_wr_bank;
  int cd_wr_addr;
  uint32_t cd_wr_data;
  int irq_out;

  /* Sequencer */
  int step;
  int counter;
  int eq_init;
  int eq_swap;
  int delay_adj;
  int delay_adj_en;
  int locked_seen;

  /* Frame found record */
  int found_offset;
  int found_swap;
  int found_bidx;

  /* Monitor */
  uint32_t counters[MON_COUNTERS];
  int seq_events[4];
  int mon_sat;
  int mon_drop;
  int mon_slip;
  int mon_pilot_err;
  int mon_pilot_valid;
  uint32_t mon_evm[4];
  int mon_evm_valid;
  uint64_t evm_acc[4];
  uint64_t evm_reg[4];
  uint64_t evm_done[4];
  int evm_capture;
  uint32_t evm_in_interval;
  int cnt_clear;
  int evm_restart;

  /* Pilot sums: X and Y correlation, then X and Y power, and the pilot count */
  int64_t mon_pevm[4];
  int mon_pevm_valid;
  int64_t pevm_acc[4];
  int64_t pevm_done[4];
  int64_t pevm_reg[4];
  uint32_t pevm_num_acc;
  uint32_t pevm_num_done;
  uint32_t pevm_num_reg;

  /* Pilot terms that the unit testbench drives for the next step */
  msl_ctrl_in_t pevm_port;
};

static int ctrl_latency_cdc(int p) { return p == 128 ? 59 : p == 64 ? 53 : 47; }

msl_ctrl_model_t *msl_ctrl_create(int p) {
  msl_ctrl_model_t *model = (msl_ctrl_model_t *)calloc(1, sizeof(*model));
  int l_cdc, l_eq = 8, l_frq = 4, l_cpr, l_frm = 5, l_dmp = 10;
  if (!model) return NULL;
  if (msl_geom_init(&model->geom, p) != 0) {
    free(model);
    return NULL;
  }
  model->l_ing = 11;
  model->l_tim = 9;
  l_cdc = ctrl_latency_cdc(p);
  l_cpr = 79 + 3 * (4 / model->geom.sub_blocks);
  model->k_frm = l_cdc + l_eq + l_frq + l_cpr + l_frm;
  model->l_pipe = model->l_ing + model->l_tim + model->k_frm + l_dmp;
  model->align_min = model->l_tim + 2;
  model->dp_bidx = model->geom.blocks_per_sf / 2;
  return model;
}

void msl_ctrl_destroy(msl_ctrl_model_t *model) { free(model); }

static void bus_reset(msl_ctrl_model_t *model) {
  model->req = 0;
  model->req_write = 0;
  model->req_addr = 0;
  model->req_wdata = 0;
  model->req_strb = 0;
  model->req_wait = 0;
  model->resp_ready = 0;
  model->resp_data = 0;
  model->resp_err = 0;
}

static void core_reset(msl_ctrl_model_t *model) {
  int k;
  model->sf = 0;
  model->bidx = 0;
  model->epoch = 0;
  model->aligned = 0;
  memset(model->valid_history, 0, sizeof(model->valid_history));
  msl_cfg_reset(model->shadow);
  msl_cfg_reset(model->staging);
  model->pending = 0;
  model->target = 0;
  model->commit_sf = 0;
  model->since_stage = 0;
  model->stage_now = 0;
  model->refuse = 0;
  model->first_lock = 0;
  model->prev_writable = 1;
  model->irq_status = 0;
  model->irq_enable = 0;
  model->seq_irq = 0;
  for (k = 0; k < 8; k++) model->seq_step[k] = CTRL_STEP_RESET;
  model->tim_delay = 0;
  model->tim_phase = 0;
  model->frm_loss = CTRL_FRM_LOSS_RESET;
  model->cd_addr = 0;
  model->cd_bank = 0;
  model->eq_tap_addr = 0;
  model->mon_interval = 0;
  model->tim_load = 0;
  model->eq_snap = 0;
  model->cd_wr_en = 0;
  model->cd_wr_bank = 0;
  model->cd_wr_addr = 0;
  model->cd_wr_data = 0;
  model->irq_out = 0;
  model->step = STEP_IDLE;
  model->counter = 0;
  model->eq_init = 0;
  model->eq_swap = 0;
  model->delay_adj = 0;
  model->delay_adj_en = 0;
  model->locked_seen = 0;
  model->found_offset = 0;
  model->found_swap = 0;
  model->found_bidx = 0;
  memset(model->counters, 0, sizeof(model->counters));
  memset(model->seq_events, 0, sizeof(model->seq_events));
  model->mon_sat = 0;
  model->mon_drop = 0;
  model->mon_slip = 0;
  model->mon_pilot_err = 0;
  model->mon_pilot_valid = 0;
  memset(model->mon_evm, 0, sizeof(model->mon_evm));
  model->mon_evm_valid = 0;
  memset(model->evm_acc, 0, sizeof(model->evm_acc));
  memset(model->evm_reg, 0, sizeof(model->evm_reg));
  memset(model->evm_done, 0, sizeof(model->evm_done));
  model->evm_capture = 0;
  model->evm_in_interval = 0;
  model->cnt_clear = 0;
  model->evm_restart = 0;
  memset(model->mon_pevm, 0, sizeof(model->mon_pevm));
  model->mon_pevm_valid = 0;
  memset(model->pevm_acc, 0, sizeof(model->pevm_acc));
  memset(model->pevm_done, 0, sizeof(model->pevm_done));
  memset(model->pevm_reg, 0, sizeof(model->pevm_reg));
  model->pevm_num_acc = 0;
  model->pevm_num_done = 0;
  model->pevm_num_reg = 0;
}

/* Commit phase, counted in cycles from the stage event */
static int commit_span(const msl_ctrl_model_t *model) {
  return model->stage_now ? 2 : model->geom.blocks_per_sf - model->dp_bidx;
}

static int is_staged(const msl_ctrl_model_t *model) {
  return model->since_stage >= 1 && model->since_stage <= commit_span(model);
}

static int is_travelling(const msl_ctrl_model_t *model) {
  int span = commit_span(model);
  return model->since_stage > span && model->since_stage <= span + model->l_pipe;
}

static int ing_apply_now(const msl_ctrl_model_t *model) {
  if (model->since_stage == 0) return 0;
  if (model->stage_now) return model->since_stage == 1;
  return model->since_stage == commit_span(model) - model->l_tim - model->l_ing - 2;
}

static int tim_apply_now(const msl_ctrl_model_t *model) {
  if (model->since_stage == 0) return 0;
  if (model->stage_now) return model->since_stage == 1;
  return model->since_stage == commit_span(model) - model->l_tim - 2;
}

static int tag_now(const msl_ctrl_model_t *model) {
  int span = commit_span(model);
  int tag = 0;
  tag |= model->valid_history[model->l_tim - 2] << MSL_TAG_VALID;
  tag |= (model->bidx == 0) << MSL_TAG_SFS;
  if (model->since_stage > 0 && model->since_stage == span) tag |= 1 << MSL_TAG_COMMIT;
  if (model->since_stage > 0 && model->since_stage == span - 1) tag |= 1 << MSL_TAG_PRE;
  tag |= model->epoch << MSL_TAG_EPOCH;
  tag |= model->aligned << MSL_TAG_ALIGNED;
  tag |= model->bidx << MSL_TAG_BIDX_LSB;
  return tag;
}

static uint32_t step_register(const msl_ctrl_model_t *model, int step) {
  return model->seq_step[step - 1];
}

static int eq_mode_of(int step) {
  if (step == STEP_CMA) return MSL_EQ_MODE_CMA;
  if (step >= STEP_RDE && step <= STEP_ALIGN) return MSL_EQ_MODE_RDE;
  if (step >= STEP_TRACK) return MSL_EQ_MODE_DD;
  return MSL_EQ_MODE_HOLD;
}

static int frq_mode_of(int step) {
  if (step >= STEP_FRQ && step <= STEP_ALIGN) return MSL_FRQ_MODE_COARSE;
  if (step >= STEP_TRACK) return MSL_FRQ_MODE_TRACK;
  return MSL_FRQ_MODE_HOLD;
}

static int staged_bank(const msl_ctrl_model_t *model) {
  return (int)msl_cfg_field(model->staging, MSL_CFG_CD_BANK_LSB, 1);
}

static int cd_writable(const msl_ctrl_model_t *model, int bank_active) {
  return !model->pending && staged_bank(model) == bank_active;
}

void msl_ctrl_peek(const msl_ctrl_model_t *model, int core_rst_n, int bus_rst_n,
                   msl_ctrl_out_t *out) {
  memset(out, 0, sizeof(*out));
  if (bus_rst_n) {
    out->prdata = model->resp_data;
    out->pready = model->resp_ready;
    out->pslverr = model->resp_err;
  }
  if (!core_rst_n) {
    out->reg_frm_loss_n = CTRL_FRM_LOSS_RESET;
    msl_cfg_reset(out->reg_stg_cfg);
    out->seq_tag = 1 << MSL_TAG_SFS;
    return;
  }
  out->irq = model->irq_out;
  memcpy(out->reg_stg_cfg, model->staging, sizeof(out->reg_stg_cfg));
  out->seq_ing_apply = ing_apply_now(model);
  out->seq_tim_apply = tim_apply_now(model);
  out->seq_tag = tag_now(model);
  out->seq_tim_loop_en = model->step >= STEP_TIM;
  out->seq_delay_adj = model->delay_adj & ((1 << model->geom.w_tdly) - 1);
  out->seq_delay_adj_en = model->delay_adj_en;
  out->reg_tim_delay = model->tim_delay;
  out->reg_tim_phase = model->tim_phase;
  out->reg_tim_load = model->tim_load;
  out->reg_cd_wr_en = model->cd_wr_en;
  out->reg_cd_wr_bank = model->cd_wr_bank;
  out->reg_cd_wr_addr = model->cd_wr_addr;
  out->reg_cd_wr_data = model->cd_wr_data;
  out->seq_eq_mode = eq_mode_of(model->step);
  out->seq_eq_init = model->eq_init;
  out->seq_eq_swap = model->eq_swap;
  out->reg_eq_snap = model->eq_snap;
  out->reg_eq_tap_addr = model->eq_tap_addr;
  out->seq_frq_mode = frq_mode_of(model->step);
  out->seq_frm_search = model->step == STEP_FRAME;
  out->reg_frm_loss_n = model->frm_loss;
  out->seq_llr_en = model->step == STEP_LOCKED;
}

/* Register view of the settings at base 0x100 (shadow) or 0x200 (staging) */
static uint32_t cfg_register(const uint32_t *cfg, int offset) {
  uint32_t value = 0;
  int k;
  if (offset >= 0x140 && offset <= 0x18C) {
    int word = (offset - 0x140) / 4;
    int width = word == 19 ? 8 : 32;
    return msl_cfg_field(cfg, MSL_CFG_DMP_LABEL_LSB + 32 * word, width);
  }
  for (k = 0; k < CTRL_FIELD_COUNT; k++)
    if (ctrl_fields[k].offset == offset)
      value |= msl_cfg_field(cfg, ctrl_fields[k].cfg_lsb, ctrl_fields[k].width)
               << ctrl_fields[k].reg_lsb;
  return value;
}

static int is_cfg_offset(int offset) {
  return (offset >= 0x100 && offset <= 0x124) || (offset >= 0x140 && offset <= 0x18C);
}

static void cfg_write(uint32_t *cfg, int offset, uint32_t value) {
  int k;
  if (offset >= 0x140 && offset <= 0x18C) {
    int word = (offset - 0x140) / 4;
    int width = word == 19 ? 8 : 32;
    msl_cfg_set_field(cfg, MSL_CFG_DMP_LABEL_LSB + 32 * word, width, value);
    return;
  }
  for (k = 0; k < CTRL_FIELD_COUNT; k++)
    if (ctrl_fields[k].offset == offset)
      msl_cfg_set_field(cfg, ctrl_fields[k].cfg_lsb, ctrl_fields[k].width,
                        (value >> ctrl_fields[k].reg_lsb) & ((1u << ctrl_fields[k].width) - 1u));
}

static uint32_t strobe_merge(uint32_t old_value, uint32_t new_value, int strb) {
  uint32_t mask = 0;
  int k;
  for (k = 0; k < 4; k++)
    if ((strb >> k) & 1) mask |= 0xffu << (8 * k);
  return (old_value & ~mask) | (new_value & mask);
}

static int is_mapped(int offset) {
  if (offset & 3) return 0;
  if (offset <= 0x024) return 1;
  if (offset >= 0x040 && offset <= 0x0FC) return 1;
  if (is_cfg_offset(offset)) return 1;
  if (offset >= 0x200 && is_cfg_offset(offset - 0x100)) return 1;
  return 0;
}

static int is_read_only(int offset) {
  if (offset == 0x000 || offset == 0x004 || offset == 0x010 || offset == 0x01C ||
      offset == 0x020 || offset == 0x024 || offset == 0x078)
    return 1;
  if (offset >= 0x080 && offset <= 0x0FC) return 1;
  if (offset >= 0x200) return 1;
  return 0;
}

/* Requests that a register access makes of the core in its action cycle */
typedef struct {
  int start;
  int stop;
  int apply_now;
  int cancel;
  int cnt_clear;
  int arm;
  uint32_t arm_value;
  int irq_clear;
  int evm_restart;
} ctrl_request_t;

static uint32_t status_word(const msl_ctrl_model_t *model, const msl_ctrl_in_t *in) {
  uint32_t value = 0;
  value |= (uint32_t)model->pending;
  value |= (uint32_t)is_staged(model) << 1;
  value |= (uint32_t)is_travelling(model) << 2;
  value |= (uint32_t)cd_writable(model, in->cdc_bank_active) << 3;
  value |= (uint32_t)model->first_lock << 4;
  value |= (uint32_t)((tag_now(model) >> MSL_TAG_EPOCH) & 1) << 5;
  value |= (uint32_t)(in->cdc_bank_active & 1) << 6;
  value |= (uint32_t)model->refuse << 8;
  return value;
}

static uint32_t read_register(const msl_ctrl_model_t *model, const msl_ctrl_in_t *in,
                              int offset) {
  const msl_geom_t *g = &model->geom;
  int tag = tag_now(model);
  if (offset >= 0x040 && offset <= 0x05C) return model->seq_step[(offset - 0x040) / 4];
  if (offset >= 0x090 && offset <= 0x09C) return model->counters[MON_SAT0 + (offset - 0x090) / 4];
  if (offset >= 0x0C4 && offset <= 0x0E0) {
    int index = (offset - 0x0C4) / 8;
    int high = ((offset - 0x0C4) / 4) & 1;
    uint64_t sum = model->evm_reg[index];
    return high ? (uint32_t)((sum >> 32) & 0xffff) : (uint32_t)sum;
  }
  if (offset >= 0x0E8 && offset <= 0x0FC) {
    int first = offset >= 0x0F4 ? 2 : 0;
    int word = ((offset - 0x0E8) / 4) % 3;
    uint64_t x = (uint64_t)model->pevm_reg[first], y = (uint64_t)model->pevm_reg[first + 1];
    if (word == 0) return (uint32_t)x;
    if (word == 1) return (uint32_t)y;
    return (uint32_t)((x >> 32) & 0xffff) | ((uint32_t)((y >> 32) & 0xffff) << 16);
  }
  if (is_cfg_offset(offset)) return cfg_register(model->shadow, offset);
  if (offset >= 0x200) return cfg_register(model->staging, offset - 0x100);
  switch (offset) {
    case 0x000:
      return CTRL_ID;
    case 0x004:
      return (uint32_t)g->p | ((uint32_t)g->eq_taps << 8) | ((uint32_t)g->cpr_w << 12) |
             ((uint32_t)g->fmt_support << 16);
    case 0x00C:
      return model->commit_sf;
    case 0x010:
      return status_word(model, in);
    case 0x014:
      return model->irq_status;
    case 0x018:
      return model->irq_enable;
    case 0x01C:
      return model->sf;
    case 0x020:
      return (uint32_t)((tag >> MSL_TAG_BIDX_LSB) & 0xff) |
             ((uint32_t)((tag >> MSL_TAG_ALIGNED) & 1) << 8);
    case 0x024:
      return (uint32_t)model->step | ((uint32_t)eq_mode_of(model->step) << 4) |
             ((uint32_t)frq_mode_of(model->step) << 6) |
             ((uint32_t)(model->step >= STEP_TIM) << 8) |
             ((uint32_t)(model->step == STEP_FRAME) << 9) | ((uint32_t)model->eq_swap << 10) |
             ((uint32_t)(model->step == STEP_LOCKED) << 11) | ((uint32_t)model->counter << 16);
    case 0x060:
      return (uint32_t)model->tim_delay;
    case 0x064:
      return (uint32_t)model->tim_phase;
    case 0x068:
      return (uint32_t)model->frm_loss;
    case 0x06C:
      return (uint32_t)model->cd_addr | ((uint32_t)model->cd_bank << 16);
    case 0x074:
      return (uint32_t)model->eq_tap_addr;
    case 0x078:
      return in->eq_tap_rdata;
    case 0x07C:
      return model->mon_interval;
    case 0x080:
      return in->tim_status;
    case 0x084:
      return in->frq_est;
    case 0x088:
      return ((uint32_t)in->cpr_phase_x & 0xffff) | (((uint32_t)in->cpr_phase_y & 0xffff) << 16);
    case 0x08C:
      return (uint32_t)(in->frm_locked & 1) | ((uint32_t)model->found_offset << 8) |
             ((uint32_t)model->found_swap << 16) | ((uint32_t)model->found_bidx << 24);
    case 0x0A0:
      return model->counters[MON_DROP];
    case 0x0A4:
      return model->counters[MON_LOCK_LOSS];
    case 0x0A8:
      return model->counters[MON_RELOCK];
    case 0x0AC:
      return model->counters[MON_SLIP];
    case 0x0B0:
      return model->counters[MON_ALIGN];
    case 0x0B4:
      return model->counters[MON_TIMEOUT];
    case 0x0B8:
      return model->counters[MON_PILOT_ERR];
    case 0x0BC:
      return model->counters[MON_PILOT_CNT];
    case 0x0C0:
      return model->counters[MON_EVM_COUNT];
    case 0x0E4:
      return model->pevm_num_reg;
    default:
      return 0;
  }
}

/* Write side effects that need no sequencer or commit decision */
static int write_register(msl_ctrl_model_t *model, const msl_ctrl_in_t *in, int offset,
                          uint32_t wdata, int strb, ctrl_request_t *req) {
  const msl_geom_t *g = &model->geom;
  uint32_t value;

  if (is_read_only(offset)) return 1;
  if (is_cfg_offset(offset)) {
    if (model->pending) return 1;
    value = strobe_merge(cfg_register(model->shadow, offset), wdata, strb);
    if (offset == 0x100 && (strb & 1) && !((g->fmt_support >> (value & 3)) & 1)) return 1;
    cfg_write(model->shadow, offset, value);
    return 0;
  }
  if (offset >= 0x040 && offset <= 0x05C) {
    int index = (offset - 0x040) / 4;
    model->seq_step[index] = strobe_merge(model->seq_step[index], wdata, strb);
    return 0;
  }
  switch (offset) {
    case 0x008: {
      int bits = (strb & 1) ? (int)(wdata & 0x7f) : 0;
      req->stop = (bits >> 1) & 1;
      req->start = bits & 1;
      req->apply_now = (bits >> 2) & 1;
      req->cancel = (bits >> 3) & 1;
      if ((bits >> 4) & 1) model->tim_load = 1;
      if ((bits >> 5) & 1) model->eq_snap = 1;
      req->cnt_clear = (bits >> 6) & 1;
      return 0;
    }
    case 0x00C:
      if (strb != 0xf) return 1;
      req->arm = 1;
      req->arm_value = wdata;
      return 0;
    case 0x014:
      req->irq_clear = (int)(strobe_merge(0, wdata, strb) & 0xfff);
      return 0;
    case 0x018:
      model->irq_enable = strobe_merge(model->irq_enable, wdata, strb) & 0xfff;
      return 0;
    case 0x060:
      model->tim_delay = (int)(strobe_merge((uint32_t)model->tim_delay, wdata, strb) &
                               ((1u << g->w_tdly) - 1u));
      return 0;
    case 0x064:
      model->tim_phase = (int)(strobe_merge((uint32_t)model->tim_phase, wdata, strb) & 0xffff);
      return 0;
    case 0x068:
      model->frm_loss = (int)(strobe_merge((uint32_t)model->frm_loss, wdata, strb) & 0xf);
      return 0;
    case 0x06C:
      value = strobe_merge((uint32_t)model->cd_addr | ((uint32_t)model->cd_bank << 16), wdata,
                           strb);
      model->cd_addr = (int)(value & ((1u << g->log2_nfft) - 1u));
      model->cd_bank = (int)((value >> 16) & 1);
      return 0;
    case 0x070:
      if (strb != 0xf) return 1;
      if (!cd_writable(model, in->cdc_bank_active)) return 1;
      if (model->cd_bank == in->cdc_bank_active && model->step != STEP_IDLE) return 1;
      model->cd_wr_en = 1;
      model->cd_wr_bank = model->cd_bank;
      model->cd_wr_addr = model->cd_addr;
      model->cd_wr_data = wdata;
      model->cd_addr = (model->cd_addr + 1) & (g->nfft - 1);
      return 0;
    case 0x074:
      model->eq_tap_addr = (int)(strobe_merge((uint32_t)model->eq_tap_addr, wdata, strb) & 0x3f);
      return 0;
    case 0x07C:
      model->mon_interval = strobe_merge(model->mon_interval, wdata, strb) & 0xffffff;
      req->evm_restart = 1;
      return 0;
    default:
      return 0;
  }
}

static uint32_t sat_add32(uint32_t value, uint32_t add) {
  uint64_t sum = (uint64_t)value + add;
  return sum > 0xffffffffu ? 0xffffffffu : (uint32_t)sum;
}

static uint64_t sat_add48(uint64_t value, uint64_t add) {
  uint64_t sum = value + add;
  uint64_t top = ((uint64_t)1 << 48) - 1;
  return sum > top ? top : sum;
}

static int timeout_return(int step) {
  switch (step) {
    case STEP_CD:
    case STEP_TIM:
      return STEP_CD;
    case STEP_CMA:
    case STEP_RDE:
    case STEP_FRQ:
    case STEP_FRAME:
      return STEP_CMA;
    default:
      return STEP_FRAME;
  }
}

void msl_ctrl_step(msl_ctrl_model_t *model, const msl_ctrl_in_t *in, msl_ctrl_out_t *out) {
  const msl_geom_t *g = &model->geom;
  ctrl_request_t req;
  int action = 0, action_err = 0, refused = 0;
  uint32_t action_data = 0;
  uint32_t irq_set = 0;
  uint32_t seq_set = 0;
  uint32_t irq_view;
  uint32_t interval;
  int cancel_commit = 0, cancel_irq = 0;
  int decision, writable;
  int next_step, next_counter, entered;
  int lol_event = 0, timeout_event = 0, rephase = 0, rephase_bidx = 0, align_event = 0;
  int relock_event = 0, arm_ok = 0;
  uint32_t step_cfg;
  int next_bidx;
  uint32_t next_sf;
  int k;

  msl_ctrl_peek(model, in->core_rst_n, in->bus_rst_n, out);
  if (!in->bus_rst_n) bus_reset(model);
  if (!in->core_rst_n) core_reset(model);

  memset(&req, 0, sizeof(req));
  irq_view = model->irq_status & model->irq_enable;
  interval = model->mon_interval;

  /* Bus group: response cycle and request capture */
  if (in->bus_rst_n) {
    int completing = model->resp_ready;
    model->resp_ready = 0;
    if (model->req && !in->bus_iso) {
      int core_down = !in->core_rst_n || in->core_iso;
      if (core_down || model->req_wait == 0) {
        action = 1;
        model->req = 0;
        if (core_down) action_err = 1;
      } else {
        model->req_wait--;
      }
    } else if (!model->req && !completing && !in->bus_iso && in->psel && in->penable) {
      int offset = in->paddr & 0xfff;
      model->req = 1;
      model->req_write = in->pwrite;
      model->req_addr = offset;
      model->req_wdata = in->pwdata;
      model->req_strb = in->pstrb;
      model->req_wait = (!in->pwrite && offset == 0x078) ? CTRL_TAP_READ_WAIT : 0;
    }
  }

  if (!in->core_rst_n) {
    if (action) {
      model->resp_ready = 1;
      model->resp_err = 1;
      model->resp_data = 0;
    }
    return;
  }

  /* Pulses last one cycle */
  model->tim_load = 0;
  model->eq_snap = 0;
  model->cd_wr_en = 0;
  model->delay_adj_en = 0;
  model->eq_init = 0;

  decision = model->pending && model->sf == model->target - 1u && model->bidx == model->dp_bidx;
  writable = cd_writable(model, in->cdc_bank_active);

  /* Sample the step register before the access. A SEQ_STEPn write loads at the end of its
     action cycle, so the sequencer uses the new DWELL and TIMEOUT from the next cycle. */
  step_cfg = model->step > STEP_IDLE && model->step < STEP_LOCKED
                 ? step_register(model, model->step)
                 : 0;

  /* Register access in its action cycle */
  if (action && !action_err) {
    int offset = model->req_addr;
    if (!is_mapped(offset)) {
      action_err = 1;
    } else if (model->req_write) {
      action_err = write_register(model, in, offset, model->req_wdata, model->req_strb, &req);
    } else {
      action_data = read_register(model, in, offset);
    }
  }

  /* The swap pulse ends after the access, because SEQ_STATUS reads the port of this cycle */
  model->eq_swap = 0;

  /* Sequencer: stop, loss of lock, alignment step, advance, timeout */
  next_step = model->step;
  next_counter = model->counter < 0xffff ? model->counter + 1 : 0xffff;
  entered = 0;
  if (req.stop) {
    if (model->pending && !decision) {
      cancel_commit = 1;
      cancel_irq = 1;
    }
    next_step = STEP_IDLE;
    entered = model->step != STEP_IDLE;
    if (req.start) refused = 1;
  } else if (model->step == STEP_IDLE) {
    if (req.start) {
      next_step = STEP_CD;
      entered = 1;
    }
  } else {
    int ret = -1;
    if (req.start) refused = 1;
    if (!in->ing_valid)
      ret = STEP_CD;
    else if (in->tim_range_err && model->step >= STEP_TIM)
      ret = STEP_TIM;
    else if (in->frm_lost && model->step >= STEP_ALIGN)
      ret = STEP_FRAME;
    if (ret >= 0) {
      next_step = ret;
      entered = 1;
      if (ret != model->step) {
        lol_event = 1;
        seq_set |= 1u << IRQ_LOCK_LOST;
      }
    } else {
      int dwell = (int)(step_cfg & 0xffff);
      int timeout = (int)(step_cfg >> 16);
      int condition = 0;
      if ((model->step == STEP_TRACK || model->step == STEP_LOCKED) && in->frm_align_step) {
        align_event = 1;
        model->delay_adj = in->frm_align_dir ? -2 : 2;
        model->delay_adj_en = 1;
        seq_set |= 1u << IRQ_ALIGN_STEP;
      }
      switch (model->step) {
        case STEP_CD:
          condition = in->cdc_bank_active == staged_bank(model);
          break;
        case STEP_FRAME:
          condition = in->frm_found;
          break;
        case STEP_ALIGN:
          condition = model->counter >= model->align_min;
          break;
        case STEP_TRACK:
          condition = in->frm_locked;
          break;
        case STEP_LOCKED:
          condition = 0;
          break;
        default:
          condition = 1;
          break;
      }
      if (align_event) {
        next_step = STEP_TRACK;
        entered = 1;
      } else if (model->step != STEP_LOCKED && model->counter >= dwell && condition) {
        next_step = model->step + 1;
        entered = 1;

        /* Frame found: capture and align */
        if (model->step == STEP_FRAME) {
          int offset = in->frm_offset;
          int index = (in->frm_sf_bidx + model->k_frm + 2 - (offset != 0)) % g->blocks_per_sf;
          if (offset != 0) {
            model->delay_adj = g->s - 2 * offset;
            model->delay_adj_en = 1;
          }
          model->eq_swap = in->frm_swap != 0;
          if (index != (model->bidx + 1) % g->blocks_per_sf || offset != 0) {
            rephase = 1;
            rephase_bidx = index;
          }
        }
      } else if (model->step != STEP_LOCKED && model->counter >= timeout) {
        next_step = timeout_return(model->step);
        entered = 1;
        timeout_event = 1;
        seq_set |= 1u << IRQ_TIMEOUT;
      }
    }
  }

  /* Commit events that cancel a pending arm */
  if ((lol_event || timeout_event || rephase) && model->pending && !decision) {
    cancel_commit = 1;
    cancel_irq = 1;
  }

  /* Commands that touch the commit */
  if (req.cancel) {
    if (!model->pending || decision)
      refused = 1;
    else
      cancel_commit = 1;
  }
  if (req.apply_now) {
    if (model->first_lock || model->pending || is_staged(model) || is_travelling(model))
      refused = 1;
  }
  if (req.arm) {
    uint32_t ahead = req.arm_value - model->sf;
    int code = 0;
    arm_ok = 0;
    if (!model->first_lock)
      code = 1;
    else if (model->pending || is_staged(model) || is_travelling(model))
      code = 2;
    else if (ahead < 1 || ahead > 0x7fffffffu)
      code = 3;
    else if (ahead == 1 && model->bidx >= model->dp_bidx)
      code = 4;
    else if (lol_event || timeout_event || rephase)
      code = 5;
    if (code) {
      model->refuse = code;
      seq_set |= 1u << IRQ_COMMIT_REFUSED;
      refused = 1;
    } else {
      arm_ok = 1;
    }
  }
  if (refused) action_err = 1;

  /* Commit controller */
  if (model->since_stage > 0) {
    int span = commit_span(model);
    if (model->since_stage == span - 1) model->epoch ^= 1;
    if (model->since_stage == span + model->l_pipe) {
      seq_set |= 1u << IRQ_COMMIT_DONE;
      model->since_stage = 0;
      model->stage_now = 0;
    } else {
      model->since_stage++;
    }
  }
  if (decision) {
    memcpy(model->staging, model->shadow, sizeof(model->staging));
    model->pending = 0;
    model->since_stage = 1;
    model->stage_now = 0;
  } else if (cancel_commit) {
    model->pending = 0;
    if (cancel_irq) seq_set |= 1u << IRQ_COMMIT_CANCELLED;
  }
  if (req.apply_now && !refused) {
    memcpy(model->staging, model->shadow, sizeof(model->staging));
    model->since_stage = 1;
    model->stage_now = 1;
  }
  if (arm_ok) {
    model->pending = 1;
    model->target = req.arm_value;
    model->commit_sf = req.arm_value;
  }

  /* Sequencer state and flags */
  if (entered) {
    next_counter = 0;
    if (next_step == STEP_CMA) model->eq_init = 1;
    if (next_step < STEP_TRACK) model->aligned = 0;
    if (next_step == STEP_TRACK && model->step == STEP_ALIGN) model->aligned = 1;
    if (next_step == STEP_LOCKED) {
      seq_set |= 1u << IRQ_LOCKED;
      if (model->locked_seen) relock_event = 1;
      model->locked_seen = 1;
      model->first_lock = 1;
    }
  }
  model->step = next_step;
  model->counter = next_counter;

  if (in->frm_found) {
    model->found_offset = in->frm_offset;
    model->found_swap = in->frm_swap;
    model->found_bidx = in->frm_sf_bidx;
  }

  /* Superframe timer */
  if (rephase) {
    next_bidx = rephase_bidx;
    next_sf = model->sf + 1u;
  } else {
    next_bidx = model->bidx + 1;
    next_sf = model->sf;
    if (next_bidx == g->blocks_per_sf) {
      next_bidx = 0;
      next_sf = model->sf + 1u;
    }
  }
  model->bidx = next_bidx;
  model->sf = next_sf;
  for (k = CTRL_VALID_HISTORY - 1; k > 0; k--) model->valid_history[k] = model->valid_history[k - 1];
  model->valid_history[0] = in->ing_valid & 1;

  /* Monitor counters from the registered inputs */
  {
    static const int counter_of[4] = {MON_LOCK_LOSS, MON_RELOCK, MON_ALIGN, MON_TIMEOUT};
    uint32_t *c = model->counters;
    int clear = model->cnt_clear;
    int restart = model->cnt_clear || model->evm_restart;

    /* The relock history is cleared in the access cycle, one cycle ahead of the counters,
       because the relock decision is taken one cycle before the event reaches its counter. */
    if (req.cnt_clear) model->locked_seen = 0;

    if (clear) {
      memset(c, 0, sizeof(model->counters));
    } else {
      for (k = 0; k < 4; k++)
        if ((model->mon_sat >> k) & 1) c[MON_SAT0 + k] = sat_add32(c[MON_SAT0 + k], 1);
      if (model->mon_drop) c[MON_DROP] = sat_add32(c[MON_DROP], 1);
      c[MON_SLIP] = sat_add32(c[MON_SLIP], (uint32_t)model->mon_slip);
      if (model->mon_pilot_valid) {
        c[MON_PILOT_ERR] = sat_add32(c[MON_PILOT_ERR], (uint32_t)model->mon_pilot_err);
        c[MON_PILOT_CNT] = sat_add32(c[MON_PILOT_CNT], 1);
      }
      for (k = 0; k < 4; k++)
        if (model->seq_events[k]) c[counter_of[k]] = sat_add32(c[counter_of[k]], 1);
    }
    if (model->mon_sat) irq_set |= 1u << IRQ_ADC_SAT;
    if (model->mon_drop) irq_set |= 1u << IRQ_DROP;
    if (model->mon_slip) irq_set |= 1u << IRQ_SLIP;

    /* Sequencer events of this cycle are counted in the next one */
    model->seq_events[0] = lol_event;
    model->seq_events[1] = relock_event;
    model->seq_events[2] = align_event;
    model->seq_events[3] = timeout_event;

    /* Publish the interval completed last cycle */
    if (model->evm_capture && !restart) {
      memcpy(model->evm_reg, model->evm_done, sizeof(model->evm_reg));
      memcpy(model->pevm_reg, model->pevm_done, sizeof(model->pevm_reg));
      model->pevm_num_reg = model->pevm_num_done;
      c[MON_EVM_COUNT] = sat_add32(c[MON_EVM_COUNT], 1);
      irq_set |= 1u << IRQ_EVM_READY;
    }
    model->evm_capture = 0;

    /* Sum the EVM interval */
    if (restart) {
      memset(model->evm_acc, 0, sizeof(model->evm_acc));
      model->evm_in_interval = 0;
      memset(model->pevm_acc, 0, sizeof(model->pevm_acc));
      model->pevm_num_acc = 0;
    } else if (interval != 0 && model->mon_evm_valid) {
      for (k = 0; k < 4; k++) model->evm_acc[k] = sat_add48(model->evm_acc[k], model->mon_evm[k]);
      model->evm_in_interval++;

      /* Pilot sums ride on the EVM terms of the same cycle */
      if (model->mon_pevm_valid) {
        for (k = 0; k < 4; k++) model->pevm_acc[k] += model->mon_pevm[k];
        model->pevm_num_acc += (uint32_t)model->geom.sub_blocks;
      }
      if (model->evm_in_interval >= interval) {
        memcpy(model->evm_done, model->evm_acc, sizeof(model->evm_done));
        memset(model->evm_acc, 0, sizeof(model->evm_acc));
        model->evm_in_interval = 0;
        memcpy(model->pevm_done, model->pevm_acc, sizeof(model->pevm_done));
        memset(model->pevm_acc, 0, sizeof(model->pevm_acc));
        model->pevm_num_done = model->pevm_num_acc;
        model->pevm_num_acc = 0;
        model->evm_capture = 1;
      }
    }

    /* Commands reach the monitor one cycle after the access */
    model->cnt_clear = req.cnt_clear;
    model->evm_restart = req.evm_restart;
  }

  /* Register the monitor inputs */
  model->mon_sat = in->ing_sat & 0xf;
  model->mon_drop = in->dmp_drop & 1;
  model->mon_slip = in->frm_slip_count & ((1 << model->geom.w_slip) - 1);
  model->mon_pilot_err = in->frm_pilot_err;
  model->mon_pilot_valid = in->frm_pilot_valid & 1;
  model->mon_evm[0] = in->cpr_evm_err_x;
  model->mon_evm[1] = in->cpr_evm_err_y;
  model->mon_evm[2] = in->cpr_evm_ref_x;
  model->mon_evm[3] = in->cpr_evm_ref_y;
  model->mon_evm_valid = in->cpr_evm_valid & 1;
  model->mon_pevm[0] = msl_wrap(in->frm_pevm_corr_x, MSL_W_PEVM_CORR);
  model->mon_pevm[1] = msl_wrap(in->frm_pevm_corr_y, MSL_W_PEVM_CORR);
  model->mon_pevm[2] = in->frm_pevm_pow_x & ((1u << MSL_W_PEVM_POW) - 1u);
  model->mon_pevm[3] = in->frm_pevm_pow_y & ((1u << MSL_W_PEVM_POW) - 1u);
  model->mon_pevm_valid = in->frm_pevm_valid & 1;

  /* Interrupt status, set wins over clear, sequencer events one cycle late */
  if (writable && !model->prev_writable) irq_set |= 1u << IRQ_CD_WRITABLE;
  model->prev_writable = writable;
  model->irq_status = (model->irq_status & ~(uint32_t)req.irq_clear) | irq_set | model->seq_irq;
  model->seq_irq = seq_set;
  model->irq_out = irq_view != 0;

  /* Response flops */
  if (action) {
    model->resp_ready = 1;
    model->resp_err = action_err;
    model->resp_data = action_err ? 0 : action_data;
  }
}

/* Reset wrapper: rst_out_n is the input three edges late, isolation spans it */
void msl_reset_sync_init(msl_reset_sync_t *state) { memset(state, 0, sizeof(*state)); }

void msl_reset_sync_step(msl_reset_sync_t *state, int rst_in_n, int *rst_out_n, int *iso_out) {
  int k;
  *rst_out_n = state->sync[3];
  *iso_out = !(state->sync[2] && state->sync[3] && state->sync[4]);
  for (k = 4; k > 0; k--) state->sync[k] = state->sync[k - 1];
  state->sync[0] = rst_in_n ? 1 : 0;
}

/* DPI */
#ifdef __cplusplus
extern "C" {
#endif

void *msl_ctrl_model_new(int p) { return msl_ctrl_create(p); }

/* Pilot sum ports of the next msl_ctrl_model_step, zero until set */
void msl_ctrl_model_pevm(void *handle, int corr_x, int corr_y, int pow_x, int pow_y, int valid) {
  msl_ctrl_model_t *model = (msl_ctrl_model_t *)handle;
  model->pevm_port.frm_pevm_corr_x = corr_x;
  model->pevm_port.frm_pevm_corr_y = corr_y;
  model->pevm_port.frm_pevm_pow_x = (uint32_t)pow_x;
  model->pevm_port.frm_pevm_pow_y = (uint32_t)pow_y;
  model->pevm_port.frm_pevm_valid = valid;
}

void msl_ctrl_model_step(
    void *handle, int core_rst_n, int core_iso, int bus_rst_n, int bus_iso, int psel, int penable,
    int pwrite, int paddr, int pwdata, int pstrb, int pprot, int ing_valid, int ing_sat,
    int tim_range_err, int tim_status, int cdc_bank_active, int eq_tap_rdata, int frq_est,
    int cpr_evm_err_x, int cpr_evm_err_y, int cpr_evm_ref_x, int cpr_evm_ref_y, int cpr_evm_valid,
    int cpr_phase_x, int cpr_phase_y, int frm_found, int frm_offset, int frm_sf_bidx, int frm_swap,
    int frm_locked, int frm_lost, int frm_slip_count, int frm_align_step, int frm_align_dir,
    int frm_pilot_err, int frm_pilot_valid, int dmp_drop, int *prdata, int *pready, int *pslverr,
    int *irq, svBitVecVal *reg_stg_cfg, int *seq_ing_apply, int *seq_tim_apply, int *seq_tag,
    int *seq_tim_loop_en, int *seq_delay_adj, int *seq_delay_adj_en, int *reg_tim_delay,
    int *reg_tim_phase, int *reg_tim_load, int *reg_cd_wr_en, int *reg_cd_wr_bank,
    int *reg_cd_wr_addr, int *reg_cd_wr_data, int *seq_eq_mode, int *seq_eq_init,
    int *seq_eq_swap, int *reg_eq_snap, int *reg_eq_tap_addr, int *seq_frq_mode,
    int *seq_frm_search, int *reg_frm_loss_n, int *seq_llr_en) {
  msl_ctrl_model_t *model = (msl_ctrl_model_t *)handle;
  msl_ctrl_in_t in;
  msl_ctrl_out_t out;
  int k;

  memset(&in, 0, sizeof(in));
  in.frm_pevm_corr_x = model->pevm_port.frm_pevm_corr_x;
  in.frm_pevm_corr_y = model->pevm_port.frm_pevm_corr_y;
  in.frm_pevm_pow_x = model->pevm_port.frm_pevm_pow_x;
  in.frm_pevm_pow_y = model->pevm_port.frm_pevm_pow_y;
  in.frm_pevm_valid = model->pevm_port.frm_pevm_valid;
  in.core_rst_n = core_rst_n;
  in.core_iso = core_iso;
  in.bus_rst_n = bus_rst_n;
  in.bus_iso = bus_iso;
  in.psel = psel;
  in.penable = penable;
  in.pwrite = pwrite;
  in.paddr = paddr;
  in.pwdata = (uint32_t)pwdata;
  in.pstrb = pstrb;
  in.pprot = pprot;
  in.ing_valid = ing_valid;
  in.ing_sat = ing_sat;
  in.tim_range_err = tim_range_err;
  in.tim_status = (uint32_t)tim_status;
  in.cdc_bank_active = cdc_bank_active;
  in.eq_tap_rdata = (uint32_t)eq_tap_rdata;
  in.frq_est = (uint32_t)frq_est;
  in.cpr_evm_err_x = (uint32_t)cpr_evm_err_x;
  in.cpr_evm_err_y = (uint32_t)cpr_evm_err_y;
  in.cpr_evm_ref_x = (uint32_t)cpr_evm_ref_x;
  in.cpr_evm_ref_y = (uint32_t)cpr_evm_ref_y;
  in.cpr_evm_valid = cpr_evm_valid;
  in.cpr_phase_x = cpr_phase_x;
  in.cpr_phase_y = cpr_phase_y;
  in.frm_found = frm_found;
  in.frm_offset = frm_offset;
  in.frm_sf_bidx = frm_sf_bidx;
  in.frm_swap = frm_swap;
  in.frm_locked = frm_locked;
  in.frm_lost = frm_lost;
  in.frm_slip_count = frm_slip_count;
  in.frm_align_step = frm_align_step;
  in.frm_align_dir = frm_align_dir;
  in.frm_pilot_err = frm_pilot_err;
  in.frm_pilot_valid = frm_pilot_valid;
  in.dmp_drop = dmp_drop;
  msl_ctrl_step(model, &in, &out);
  *prdata = (int)out.prdata;
  *pready = out.pready;
  *pslverr = out.pslverr;
  *irq = out.irq;
  for (k = 0; k < MSL_CFG_WORDS; k++) reg_stg_cfg[k] = out.reg_stg_cfg[k];
  *seq_ing_apply = out.seq_ing_apply;
  *seq_tim_apply = out.seq_tim_apply;
  *seq_tag = out.seq_tag;
  *seq_tim_loop_en = out.seq_tim_loop_en;
  *seq_delay_adj = out.seq_delay_adj;
  *seq_delay_adj_en = out.seq_delay_adj_en;
  *reg_tim_delay = out.reg_tim_delay;
  *reg_tim_phase = out.reg_tim_phase;
  *reg_tim_load = out.reg_tim_load;
  *reg_cd_wr_en = out.reg_cd_wr_en;
  *reg_cd_wr_bank = out.reg_cd_wr_bank;
  *reg_cd_wr_addr = out.reg_cd_wr_addr;
  *reg_cd_wr_data = (int)out.reg_cd_wr_data;
  *seq_eq_mode = out.seq_eq_mode;
  *seq_eq_init = out.seq_eq_init;
  *seq_eq_swap = out.seq_eq_swap;
  *reg_eq_snap = out.reg_eq_snap;
  *reg_eq_tap_addr = out.reg_eq_tap_addr;
  *seq_frq_mode = out.seq_frq_mode;
  *seq_frm_search = out.seq_frm_search;
  *reg_frm_loss_n = out.reg_frm_loss_n;
  *seq_llr_en = out.seq_llr_en;
}

void *msl_reset_sync_model_new(void) {
  msl_reset_sync_t *state = (msl_reset_sync_t *)calloc(1, sizeof(*state));
  if (state) msl_reset_sync_init(state);
  return state;
}

void msl_reset_sync_model_step(void *handle, int rst_in_n, int *rst_out_n, int *iso_out) {
  msl_reset_sync_step((msl_reset_sync_t *)handle, rst_in_n, rst_out_n, iso_out);
}

#ifdef __cplusplus
}
#endif
