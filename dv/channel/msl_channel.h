/* Coherent channel generator */
#ifndef MSL_CHANNEL_H
#define MSL_CHANNEL_H

#include <stdint.h>

#include "msl_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Lanes of the ADC */
#define MSL_LANE_XI 0
#define MSL_LANE_XQ 1
#define MSL_LANE_YI 2
#define MSL_LANE_YQ 3

/* Symbol info word fields */
#define MSL_INFO_PAYLOAD 0
#define MSL_INFO_FMT_LSB 1
#define MSL_INFO_SFPOS_LSB 3
#define MSL_INFO_PILOT_ERR_X 16
#define MSL_INFO_PILOT_ERR_Y 17

/* Quadrant phase steps the generator can hold at once */
#define MSL_CHANNEL_SLIPS 32

typedef struct {
  int p;
  uint32_t seed;
  int format;
  int next_format;
  int start_symbol;
  int frame_on;
  double symbol_rate;
  double wavelength_nm;
  double rolloff;
  int unshaped;
  double cd_ps_nm;
  double pol_theta;
  double pol_phase;
  double skew[4];
  double cfo_hz;
  double linewidth_hz;
  int awgn_on;
  double esn0_db;
  long long esn0_step_block;
  double esn0_step_db;
  double clock_ppm;
  double synth_ppm_per_lsb;
  int synth_delay;
  double synth_tau;
  double adc_gain;
  double cfo_rate_hz_per_s;
  int signal_on;
  long long burst_block;
  int burst_blocks;
  double burst_gain;
  int pilot_error_every;
  int pilot_error_pols;
  long long slip_at;
  int slip_pols;
  double x_carrier_phase;
  double y_carrier_phase;
  double y_carrier_hz;
  int label[4][64];
} msl_channel_cfg_t;

/* Symbol k of the transmitter sits at field sample 2k. ADC sample n of block b reads the
   field at sample b*S + n - delay_samples - skew, so a positive skew delays the lane.
   tx_x and tx_y hold symbols b*P to b*P + P - 1 in symbol LSBs (odd grid coordinates
   times GRID of the format). */
typedef struct {
  int adc[4][MSL_S_MAX];
  int adc_valid;
  int tx_x[2 * MSL_P_MAX];
  int tx_y[2 * MSL_P_MAX];
  int bits_x[MSL_P_MAX];
  int bits_y[MSL_P_MAX];
  int info[MSL_P_MAX];
  long long tx_symbol;
  int clip_count;
  double delay_samples;
} msl_channel_out_t;

typedef struct msl_channel msl_channel_t;

/* Defaults: every impairment off, QPSK, frame on, gain 64 codes per unit amplitude */
void msl_channel_defaults(msl_channel_cfg_t *cfg, int p);

msl_channel_t *msl_channel_create(const msl_channel_cfg_t *cfg);
void msl_channel_destroy(msl_channel_t *channel);

/* Change a setting by name, returns 0 or -1 for an unknown name or a full slip list.
   Setting slip_turn to q (1 to 3) schedules a phase step of q quadrants at symbol slip_at of
   the polarizations in slip_pols (bit 0 X, bit 1 Y). unshaped = 1 sends each symbol as one
   field sample with zero between symbols instead of through the root-raised-cosine filter
   (the same mean power per sample). x_carrier_phase (rad) turns the
   transmitted X polarization by a static phase. y_carrier_phase (rad) and y_carrier_hz
   turn the transmitted Y polarization against X by a static phase and a phase ramp. */
int msl_channel_set(msl_channel_t *channel, const char *name, double value);

/* Read a state by name: cfo_hz (with drift), pilot_errors_x, pilot_errors_y, slips_sent,
   tx_symbol (next symbol to transmit), adc_block; returns 0 for an unknown name and sets *ok */
double msl_channel_get(const msl_channel_t *channel, const char *name, int *ok);

/* Set the label of one constellation point (point index as the demapper table) */
void msl_channel_set_label(msl_channel_t *channel, int format, int point, int label);

/* Produce one block. freq_corr is the synthesizer correction port in this cycle. */
void msl_channel_step(msl_channel_t *channel, int freq_corr, msl_channel_out_t *out);

/* Points of a format in demapper order, odd grid coordinates, returns the count */
int msl_channel_points(int format, int *coord_i, int *coord_q);

/* Symbol LSBs per grid step of a format */
int msl_channel_grid(int format);

/* Frame symbols as sign bits bI | bQ << 1 (a set bit sends the negative level) */
int msl_channel_sync_symbol(int pol, int index);
int msl_channel_pilot_symbol(int pol, int period);

/* Pilot and sync level of a format in grid units */
int msl_channel_pilot_level(int format);

/* Write the label table of a configuration into a settings bus */
void msl_channel_pack_labels(const msl_channel_cfg_t *cfg, uint32_t *reg_stg_cfg);

/* Dispersion compensation bank in the cdc coefficient format (NFFT words, imaginary part in
   the upper half), delayed by delay samples (S/2 centres the impulse response) */
void msl_channel_cd_bank(int p, double cd_ps_nm, double wavelength_nm, double delay, uint32_t *coef);

/* The same bank with its passband edge margin_hz above the signal edge (2.5 GHz in
   msl_channel_cd_bank, the carrier offset range), or with every bin passed when margin_hz < 0 */
void msl_channel_cd_bank_band(int p, double cd_ps_nm, double wavelength_nm, double delay, double margin_hz,
                              uint32_t *coef);

/* Phase curvature theta of a dispersion, and the delay a new bank needs to keep the group
   delay at a carrier offset */
double msl_channel_cd_theta(int p, double cd_ps_nm, double wavelength_nm);
double msl_channel_cd_delay(int p, double delay, double cd_old_ps_nm, double cd_new_ps_nm,
                            double wavelength_nm, double cfo_hz);

int msl_channel_block(const msl_channel_t *channel);
const msl_channel_cfg_t *msl_channel_config(const msl_channel_t *channel);

#ifdef __cplusplus
}
#endif

#endif
