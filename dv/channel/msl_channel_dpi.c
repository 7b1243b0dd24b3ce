/* Channel generator DPI wrapper */
#include <stdio.h>
#include <stdlib.h>

#include "svdpi.h"

#include "msl_channel.h"
#include "msl_model_dpi.h"

#ifdef __cplusplus
extern "C" {
#endif

void *msl_channel_new(int p, int seed) {
  msl_channel_cfg_t cfg;
  msl_channel_defaults(&cfg, p);
  cfg.seed = (uint32_t)seed;
  return msl_channel_create(&cfg);
}

int msl_channel_set_param(void *handle, const char *name, double value) {
  return msl_channel_set((msl_channel_t *)handle, name, value);
}

/* A state of the generator by name, failing the run on an unknown name */
double msl_channel_get_param(void *handle, const char *name) {
  int ok;
  double value = msl_channel_get((msl_channel_t *)handle, name, &ok);
  if (!ok) {
    fprintf(stderr, "channel generator has no state %s\n", name);
    exit(1);
  }
  return value;
}

void msl_channel_set_point_label(void *handle, int format, int point, int label) {
  msl_channel_set_label((msl_channel_t *)handle, format, point, label);
}

/* Word i of the 616-bit label table, as the CFG_LABELi registers take it */
int msl_channel_label_word(void *handle, int index) {
  uint32_t cfg[MSL_CFG_WORDS] = {0};
  msl_channel_pack_labels(msl_channel_config((msl_channel_t *)handle), cfg);
  return (int)msl_cfg_field(cfg, MSL_CFG_DMP_LABEL_LSB + 32 * index,
                            (index == MSL_W_DMP_LABEL / 32) ? MSL_W_DMP_LABEL % 32 : 32);
}

void msl_channel_next(void *handle, int freq_corr, const svOpenArrayHandle xi,
                      const svOpenArrayHandle xq, const svOpenArrayHandle yi,
                      const svOpenArrayHandle yq, const svOpenArrayHandle tx_x,
                      const svOpenArrayHandle tx_y, const svOpenArrayHandle bits_x,
                      const svOpenArrayHandle bits_y, const svOpenArrayHandle info,
                      int *clip_count, double *delay_samples) {
  static msl_channel_out_t out;
  msl_channel_t *channel = (msl_channel_t *)handle;
  int p = msl_channel_block(channel);

  msl_channel_step(channel, freq_corr, &out);
  msl_dpi_put_ints(xi, out.adc[MSL_LANE_XI], 2 * p);
  msl_dpi_put_ints(xq, out.adc[MSL_LANE_XQ], 2 * p);
  msl_dpi_put_ints(yi, out.adc[MSL_LANE_YI], 2 * p);
  msl_dpi_put_ints(yq, out.adc[MSL_LANE_YQ], 2 * p);
  msl_dpi_put_ints(tx_x, out.tx_x, 2 * p);
  msl_dpi_put_ints(tx_y, out.tx_y, 2 * p);
  msl_dpi_put_ints(bits_x, out.bits_x, p);
  msl_dpi_put_ints(bits_y, out.bits_y, p);
  msl_dpi_put_ints(info, out.info, p);
  *clip_count = out.clip_count;
  *delay_samples = out.delay_samples;
}

void msl_channel_cd_bank_dpi(int p, double cd_ps_nm, double wavelength_nm, double delay,
                             const svOpenArrayHandle coef) {
  static uint32_t words[MSL_NFFT_MAX];
  static int values[MSL_NFFT_MAX];
  int k;
  msl_channel_cd_bank(p, cd_ps_nm, wavelength_nm, delay, words);
  for (k = 0; k < 4 * p; k++) values[k] = (int)words[k];
  msl_dpi_put_ints(coef, values, 4 * p);
}

double msl_channel_cd_delay_dpi(int p, double delay, double cd_old_ps_nm, double cd_new_ps_nm,
                                double wavelength_nm, double cfo_hz) {
  return msl_channel_cd_delay(p, delay, cd_old_ps_nm, cd_new_ps_nm, wavelength_nm, cfo_hz);
}

void msl_channel_free(void *handle) { msl_channel_destroy((msl_channel_t *)handle); }

#ifdef __cplusplus
}
#endif
