/* Receiver programming of the model harnesses */
#ifndef MSL_HARNESS_H
#define MSL_HARNESS_H

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "msl_channel.h"
#include "msl_model.h"
#include "msl_regs.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define MSL_HARNESS_APB_WAIT 64
#define MSL_HARNESS_RELOCK_DWELL 512u

/* Loop gains and sequencer steps, in register units and cycles */
typedef struct {
  uint32_t tim_ki;
  uint32_t mu_cma;
  uint32_t mu_rde;
  uint32_t mu_dd;
  uint32_t frq_kc;
  uint32_t frq_kp;
  uint32_t frq_ki;
  uint32_t dwell[9];
  uint32_t timeout[9];
  double cd_margin_hz;
} msl_harness_settings_t;

#define MSL_HARNESS_SETTINGS                                                  \
  {                                                                           \
    0, 7, 9, 8, 6, 1, 3, {0, 4, 0, 4000, 1000, 1000, 0, 0, 0},                \
        {0, 2000, 0, 8000, 4000, 4000, 0, 200, 0}, 2.5e9                      \
  }

/* Register access of one harness */
typedef struct {
  void *bench;
  void (*write)(void *bench, uint32_t addr, uint32_t data);
  uint32_t (*read)(void *bench, uint32_t addr);
  void (*run)(void *bench, long long cycles);
} msl_harness_bus_t;

/* What a cold start programs besides the settings */
typedef struct {
  int p;
  const msl_geom_t *geom;
  const msl_channel_cfg_t *channel;
  double cd_span;
  const double *skew;
  uint32_t mode;
  uint32_t llr_scale;
  uint32_t timing_kp;
} msl_harness_start_t;

/* One APB transfer through the model ports, returns PSLVERR */
static inline int msl_harness_apb(msl_rx_in_t *in, const msl_rx_out_t *out, void (*cycle)(void *),
                                  void *bench, int write, uint32_t addr, uint32_t data, uint32_t *rdata) {
  int wait = 0, err;
  in->psel = 1;
  in->penable = 0;
  in->pwrite = write;
  in->paddr = (int)addr;
  in->pwdata = data;
  in->pstrb = write ? 0xf : 0;
  cycle(bench);
  in->penable = 1;
  do {
    cycle(bench);
  } while (!out->pready && ++wait < MSL_HARNESS_APB_WAIT);
  err = out->pready ? out->pslverr : 1;
  if (rdata) *rdata = out->prdata;

  /* Leave the bus idle from the next cycle, so a following transfer starts back to back */
  in->psel = 0;
  in->penable = 0;
  in->pwrite = 0;
  in->pstrb = 0;
  return err;
}

/* Dispersion whose impulse response fills the given fraction of the span */
static inline double msl_harness_span_dispersion(int p, double fraction) {
  msl_geom_t g;
  if (msl_geom_init(&g, p) != 0) return 0.0;
  return fraction * g.cd_span * M_PI / msl_channel_cd_theta(p, 1.0, 1550.0);
}

/* Skew register value that cancels a channel lane delay. The offset of five samples keeps every
   lane positive and, with the fixed sample of the skew filter, makes the common ingest delay even,
   so symbol centres stay on even lanes where the timing detector has its stable zero. */
static inline uint32_t msl_harness_skew_code(double skew) {
  int code = (int)floor((5.0 - skew) * 64.0 + 0.5);
  return (uint32_t)(code & 0x3ff);
}

/* Timing step dwell and gain. The proportional step saturates below the 0.005 sample per cycle
   that 20 ppm moves the large build, so the NCO slips until the integral path has taken up the
   clock offset. The large build starts at kp = 1, which pulls in about three times faster than
   kp = 2, and the small build keeps kp = 2 because kp = 1 only adds jitter there. The dwell keeps
   CMA off until the offset is inside the hold-in range. */
static inline uint32_t msl_harness_timing_dwell(int p, const msl_harness_settings_t *settings) {
  if (settings->dwell[2]) return settings->dwell[2];
  return p == 32 ? 1000u : 3000u;
}

/* Dwell of the frequency step, long enough for the three coarse stages of the KC in use */
static inline uint32_t msl_harness_frequency_dwell(const msl_harness_settings_t *settings) {
  uint32_t kc = settings->frq_kc < 10u ? settings->frq_kc : 10u;
  uint32_t stages = 3u * (1u << kc) + 200u;
  return settings->dwell[5] > stages ? settings->dwell[5] : stages;
}

static inline uint32_t msl_harness_timing_kp(int p, int cold_kp) {
  if (cold_kp >= 0) return (uint32_t)cold_kp;
  return p == 128 ? 1u : 2u;
}

/* Program a cold start the way software does, then apply and start */
static inline void msl_harness_program(const msl_harness_bus_t *bus, const msl_harness_start_t *start,
                                       const msl_harness_settings_t *settings) {
  static uint32_t coef[MSL_NFFT_MAX];
  uint32_t cfg[MSL_CFG_WORDS];
  int blocks = start->geom->blocks_per_sf, k;

  /* Bank 0 compensates the channel dispersion */
  msl_channel_cd_bank_band(start->p, msl_harness_span_dispersion(start->p, start->cd_span), 1550.0,
                           start->geom->s / 2.0, settings->cd_margin_hz, coef);
  bus->write(bus->bench, MSL_CD_ADDR, 0);
  for (k = 0; k < start->geom->nfft; k++) bus->write(bus->bench, MSL_CD_DATA, coef[k]);

  /* Labels, format, window and gains */
  memset(cfg, 0, sizeof(cfg));
  msl_channel_pack_labels(start->channel, cfg);
  for (k = 0; k < (int)MSL_CFG_LABEL_WORDS; k++)
    bus->write(bus->bench, MSL_CFG_LABEL(k),
               msl_cfg_field(cfg, MSL_CFG_DMP_LABEL_LSB + 32 * k, k == MSL_CFG_LABEL_WORDS - 1 ? 8 : 32));
  bus->write(bus->bench, MSL_CFG_MODE, start->mode);
  bus->write(bus->bench, MSL_CFG_ING, 8u | (8u << 8));
  for (k = 0; k < 4; k++) bus->write(bus->bench, MSL_CFG_SKEW(k), msl_harness_skew_code(start->skew[k]));
  bus->write(bus->bench, MSL_CFG_TIM, start->timing_kp | (settings->tim_ki << 8));
  bus->write(bus->bench, MSL_CFG_EQ, settings->mu_cma | (settings->mu_rde << 8) | (settings->mu_dd << 16));
  bus->write(bus->bench, MSL_CFG_FRQ, settings->frq_kc | (settings->frq_kp << 8) | (settings->frq_ki << 16));
  bus->write(bus->bench, MSL_CFG_DMP_SCALE, start->llr_scale);
  bus->write(bus->bench, MSL_FRM_LOSS, 4);

  /* Dwell and timeout of each step, in cycles */
  for (k = 1; k <= 8; k++) {
    uint32_t dwell = k == 2 ? msl_harness_timing_dwell(start->p, settings) : settings->dwell[k];
    uint32_t timeout = k == 2 ? 2 * dwell : settings->timeout[k];
    if (k == 5) {
      dwell = msl_harness_frequency_dwell(settings);
      if (timeout <= dwell) timeout = dwell + 1000u;
    }
    if (k == 6 && timeout == 0) timeout = (uint32_t)(5 * blocks + 400);
    if (k == 8 && timeout == 0) timeout = (uint32_t)(4 * blocks + 400);
    bus->write(bus->bench, MSL_SEQ_STEP(k), dwell | (timeout << 16));
  }
  bus->write(bus->bench, MSL_IRQ_STATUS, MSL_IRQ_ALL);

  /* Apply and start */
  bus->write(bus->bench, MSL_CMD, MSL_CMD_APPLY_NOW);
  bus->run(bus->bench, 4);
  bus->write(bus->bench, MSL_CMD, MSL_CMD_START);
}

/* Shorten the timing step for relocks and commit the tracking gain two superframes ahead. Returns
   the superframe of the commit, or -1 when the gain stays. */
static inline long long msl_harness_track(const msl_harness_bus_t *bus, uint32_t relock_dwell,
                                          const msl_harness_settings_t *settings, int track_kp,
                                          uint32_t cold_kp) {
  uint32_t sf;
  if (relock_dwell > 0) bus->write(bus->bench, MSL_SEQ_STEP(2), relock_dwell | (2 * relock_dwell << 16));
  if (track_kp < 0 || (uint32_t)track_kp == cold_kp) return -1;
  bus->write(bus->bench, MSL_CFG_TIM, (uint32_t)track_kp | (settings->tim_ki << 8));
  sf = bus->read(bus->bench, MSL_SF_COUNT);
  bus->write(bus->bench, MSL_COMMIT_SF, sf + 2);
  return (long long)sf + 2;
}

#endif
