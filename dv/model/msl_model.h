/* Marsala-DSP reference model */
#ifndef MSL_MODEL_H
#define MSL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ==================================================================
 * Common definitions
 * ================================================================== */

/* Word widths, as in msl_defs.vh */
#define MSL_W_ADC 8
#define MSL_W_SMP 10
#define MSL_W_SYM 10
#define MSL_W_ERR 12
#define MSL_W_PH 16
#define MSL_W_COEF 16
#define MSL_W_TAP 16
#define MSL_W_TED 24
#define MSL_W_FCORR 24
#define MSL_W_EVM 32
#define MSL_W_PEVM_CORR 14
#define MSL_W_PEVM_POW 22
#define MSL_W_LLR 4
#define MSL_W_TPH 16
#define MSL_W_SF 32
#define MSL_W_STATUS 32
#define MSL_G 16
#define MSL_SUB_LEN 32
#define MSL_SF_LEN 8192
#define MSL_SYNC_LEN 64

/* Largest build, for array sizes */
#define MSL_P_MAX 128
#define MSL_S_MAX (2 * MSL_P_MAX)
#define MSL_NFFT_MAX (4 * MSL_P_MAX)
#define MSL_TAPS_MAX 15

/* Formats and grid units */
#define MSL_FMT_QPSK 0
#define MSL_FMT_QAM16 1
#define MSL_FMT_QAM32 2
#define MSL_FMT_QAM64 3
#define MSL_GRID_QPSK 128
#define MSL_GRID_QAM16 64
#define MSL_GRID_QAM32 48
#define MSL_GRID_QAM64 40

/* Block tag fields */
#define MSL_TAG_VALID 0
#define MSL_TAG_SFS 1
#define MSL_TAG_COMMIT 2
#define MSL_TAG_PRE 3
#define MSL_TAG_EPOCH 4
#define MSL_TAG_ALIGNED 5
#define MSL_TAG_BIDX_LSB 6
#define MSL_W_BIDX 8
#define MSL_W_TAG (MSL_TAG_BIDX_LSB + MSL_W_BIDX)

/* Settings bus fields */
#define MSL_W_CFG 744
#define MSL_CFG_WORDS ((MSL_W_CFG + 31) / 32)
#define MSL_W_SKEW 10
#define MSL_W_SHIFT 4
#define MSL_W_GAIN 5
#define MSL_W_CPR_A 3
#define MSL_W_DMP_SCALE 6
#define MSL_W_DMP_LABEL 616
#define MSL_CFG_FMT_LSB 0
#define MSL_CFG_CPR_A_LSB 2
#define MSL_CFG_CD_BANK_LSB 5
#define MSL_CFG_ING_DC_SHIFT_LSB 6
#define MSL_CFG_ING_GS_SHIFT_LSB 10
#define MSL_CFG_TIM_KP_LSB 14
#define MSL_CFG_TIM_KI_LSB 19
#define MSL_CFG_EQ_MU_CMA_LSB 24
#define MSL_CFG_EQ_MU_RDE_LSB 28
#define MSL_CFG_EQ_MU_DD_LSB 32
#define MSL_CFG_FRQ_KC_LSB 36
#define MSL_CFG_FRQ_KP_LSB 41
#define MSL_CFG_FRQ_KI_LSB 46
#define MSL_CFG_ING_SKEW_LSB 55
/* Reset values of the estimator and loop settings */
#define MSL_CFG_ING_DC_SHIFT_RESET 8
#define MSL_CFG_ING_GS_SHIFT_RESET 8
#define MSL_CFG_TIM_KP_RESET 2
#define MSL_CFG_TIM_KI_RESET 0
#define MSL_CFG_EQ_MU_CMA_RESET 7
#define MSL_CFG_EQ_MU_RDE_RESET 9
#define MSL_CFG_EQ_MU_DD_RESET 8
#define MSL_CFG_FRQ_KC_RESET 6
#define MSL_CFG_FRQ_KP_RESET 1
#define MSL_CFG_FRQ_KI_RESET 3
#define MSL_CFG_DMP_SCALE_LSB 95
#define MSL_CFG_DMP_LABEL_LSB 128
#define MSL_LBL_QPSK_OFS 0
#define MSL_LBL_QAM16_OFS 8
#define MSL_LBL_QAM32_OFS 72
#define MSL_LBL_QAM64_OFS 232

/* Sequencer modes */
#define MSL_EQ_MODE_HOLD 0
#define MSL_EQ_MODE_CMA 1
#define MSL_EQ_MODE_RDE 2
#define MSL_EQ_MODE_DD 3
#define MSL_FRQ_MODE_HOLD 0
#define MSL_FRQ_MODE_COARSE 1
#define MSL_FRQ_MODE_TRACK 2

/* Build geometry */
typedef struct {
  int p;
  int s;
  int nfft;
  int log2_nfft;
  int cd_span;
  int sub_blocks;
  int blocks_per_sf;
  int eq_taps;
  int cpr_w;
  int fmt_support;
  int w_lane;
  int w_tdly;
  int w_slip;
  int llr_slots;
} msl_geom_t;

static inline int msl_clog2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

/* Fill the geometry of build P (32, 64 or 128). Returns 0, or -1 for any other P. */
static inline int msl_geom_init(msl_geom_t *geom, int p) {
  if (p != 32 && p != 64 && p != 128) return -1;
  geom->p = p;
  geom->s = 2 * p;
  geom->nfft = 4 * p;
  geom->log2_nfft = msl_clog2(4 * p);
  geom->cd_span = 2 * p;
  geom->sub_blocks = p / MSL_SUB_LEN;
  geom->blocks_per_sf = MSL_SF_LEN / p;
  geom->eq_taps = (p == 64) ? 11 : 15;
  geom->cpr_w = (p == 64) ? 8 : 9;
  geom->fmt_support = (p == 64) ? 0x7 : 0xf;
  geom->w_lane = msl_clog2(p);
  geom->w_tdly = msl_clog2(2 * p) + 2;
  geom->w_slip = msl_clog2(2 * (p / MSL_SUB_LEN) + 1);
  geom->llr_slots = (p == 64) ? 5 : 6;
  return 0;
}

/* Fixed-point helpers. Right shifts of negative values are arithmetic (gcc). */
static inline int64_t msl_sat(int64_t value, int bits) {
  int64_t top = ((int64_t)1 << (bits - 1)) - 1;
  if (value > top) return top;
  if (value < -top - 1) return -top - 1;
  return value;
}

static inline int msl_is_sat(int64_t value, int bits) {
  return msl_sat(value, bits) != value;
}

static inline int64_t msl_wrap(int64_t value, int bits) {
  uint64_t mask = (bits >= 64) ? ~(uint64_t)0 : (((uint64_t)1 << bits) - 1);
  uint64_t raw = (uint64_t)value & mask;
  if (bits < 64 && (raw >> (bits - 1)) & 1) raw |= ~mask;
  return (int64_t)raw;
}

static inline uint64_t msl_mask(int64_t value, int bits) {
  return (uint64_t)value & ((bits >= 64) ? ~(uint64_t)0 : (((uint64_t)1 << bits) - 1));
}

/* Shift right, truncating toward minus infinity */
static inline int64_t msl_shr_floor(int64_t value, int shift) {
  return shift > 0 ? (value >> shift) : value;
}

/* Shift right, rounding half up (toward plus infinity on ties) */
static inline int64_t msl_shr_half_up(int64_t value, int shift) {
  return shift > 0 ? ((value + ((int64_t)1 << (shift - 1))) >> shift) : value;
}

/* Shift right, rounding half to even */
static inline int64_t msl_shr_half_even(int64_t value, int shift) {
  int64_t low, half, base;
  if (shift <= 0) return value;
  base = value >> shift;
  low = value & (((int64_t)1 << shift) - 1);
  half = (int64_t)1 << (shift - 1);
  if (low > half || (low == half && (base & 1))) base++;
  return base;
}

/* Shift right, rounding half away from zero */
static inline int64_t msl_shr_half_away(int64_t value, int shift) {
  if (shift <= 0) return value;
  if (value >= 0) return (value + ((int64_t)1 << (shift - 1))) >> shift;
  return -((-value + ((int64_t)1 << (shift - 1))) >> shift);
}

/* Shift right, truncating toward zero */
static inline int64_t msl_shr_trunc(int64_t value, int shift) {
  if (shift <= 0) return value;
  return value >= 0 ? (value >> shift) : -((-value) >> shift);
}

/* Settings bus access, 32-bit words with bit 0 of word 0 the bus LSB */
static inline uint32_t msl_cfg_field(const uint32_t *cfg, int lsb, int width) {
  uint32_t value = 0;
  int bit;
  for (bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    value |= ((cfg[pos >> 5] >> (pos & 31)) & 1u) << bit;
  }
  return value;
}

static inline void msl_cfg_set_field(uint32_t *cfg, int lsb, int width, uint32_t value) {
  int bit;
  for (bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    uint32_t one = 1u << (pos & 31);
    if ((value >> bit) & 1u) cfg[pos >> 5] |= one;
    else cfg[pos >> 5] &= ~one;
  }
}

/* Reset value of a settings set: the estimator and loop settings, every other field zero */
static inline void msl_cfg_reset(uint32_t *cfg) {
  int word;
  for (word = 0; word < MSL_CFG_WORDS; word++) cfg[word] = 0;
  msl_cfg_set_field(cfg, MSL_CFG_ING_DC_SHIFT_LSB, MSL_W_SHIFT, MSL_CFG_ING_DC_SHIFT_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_ING_GS_SHIFT_LSB, MSL_W_SHIFT, MSL_CFG_ING_GS_SHIFT_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_TIM_KP_LSB, MSL_W_GAIN, MSL_CFG_TIM_KP_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_TIM_KI_LSB, MSL_W_GAIN, MSL_CFG_TIM_KI_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_EQ_MU_CMA_LSB, 4, MSL_CFG_EQ_MU_CMA_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_EQ_MU_RDE_LSB, 4, MSL_CFG_EQ_MU_RDE_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_EQ_MU_DD_LSB, 4, MSL_CFG_EQ_MU_DD_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_FRQ_KC_LSB, MSL_W_GAIN, MSL_CFG_FRQ_KC_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_FRQ_KP_LSB, MSL_W_GAIN, MSL_CFG_FRQ_KP_RESET);
  msl_cfg_set_field(cfg, MSL_CFG_FRQ_KI_LSB, MSL_W_GAIN, MSL_CFG_FRQ_KI_RESET);
}

/* Direct DFT in double precision, sign -1 forward and +1 inverse, no scaling */
void msl_dft_direct(int n, const double *in_re, const double *in_im, double *out_re,
                    double *out_im, int sign);

/* Radix-2 FFT in double precision, in place, sign -1 forward and +1 inverse, no scaling */
void msl_fft_double(int n, double *re, double *im, int sign);

/* ==================================================================
 * Sample-domain units: ingest, timing, cdc, equalizer
 *
 * Each unit model is stepped once per clock. The step takes the values
 * on the unit's input ports in that cycle and returns the values on its
 * output ports in the same cycle, so a block given in call n appears in
 * the outputs of call n + L_<unit>. Outputs are registered, so the
 * outputs of a call never depend on the inputs of the same call, except
 * that rst_n low gives the reset outputs at once (asynchronous reset).
 * Complex buses are int arrays, lane k real part at 2k and imaginary
 * part at 2k + 1. The settings bus is MSL_CFG_WORDS 32-bit words.
 * Other ports hold the raw port bits, zero extended, and signed inputs
 * are sign extended from their port width by the model.
 * A peek returns what the next step will return without changing any
 * state, so a chained model can close its feedback loops.
 * ================================================================== */

/* Ingest */
typedef struct {
  int rst_n;
  int adc_xi[MSL_S_MAX];
  int adc_xq[MSL_S_MAX];
  int adc_yi[MSL_S_MAX];
  int adc_yq[MSL_S_MAX];
  int adc_valid;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_ing_apply;
} msl_ingest_in_t;

typedef struct {
  int ing_x[2 * MSL_S_MAX];
  int ing_y[2 * MSL_S_MAX];
  int ing_valid;
  int ing_sat;
} msl_ingest_out_t;

typedef struct msl_ingest_model msl_ingest_model_t;
msl_ingest_model_t *msl_ingest_create(int p);
void msl_ingest_destroy(msl_ingest_model_t *model);
void msl_ingest_step(msl_ingest_model_t *model, const msl_ingest_in_t *in,
                     msl_ingest_out_t *out);
void msl_ingest_peek(const msl_ingest_model_t *model, int rst_n, msl_ingest_out_t *out);

/* Timing */
typedef struct {
  int rst_n;
  int ing_x[2 * MSL_S_MAX];
  int ing_y[2 * MSL_S_MAX];
  int ing_valid;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_tim_apply;
  int seq_tag;
  int seq_tim_loop_en;
  int seq_delay_adj;
  int seq_delay_adj_en;
  int reg_tim_delay;
  int reg_tim_phase;
  int reg_tim_load;
  int cdc_ted;
  int cdc_ted_valid;
} msl_timing_in_t;

typedef struct {
  int tim_x[2 * MSL_S_MAX];
  int tim_y[2 * MSL_S_MAX];
  int tim_tag;
  int tim_freq_corr;
  int tim_range_err;
  uint32_t tim_status;
} msl_timing_out_t;

typedef struct msl_timing_model msl_timing_model_t;
msl_timing_model_t *msl_timing_create(int p);
void msl_timing_destroy(msl_timing_model_t *model);
void msl_timing_step(msl_timing_model_t *model, const msl_timing_in_t *in,
                     msl_timing_out_t *out);
void msl_timing_peek(const msl_timing_model_t *model, int rst_n, msl_timing_out_t *out);

/* Dispersion compensation */
typedef struct {
  int rst_n;
  int tim_x[2 * MSL_S_MAX];
  int tim_y[2 * MSL_S_MAX];
  int tim_tag;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int reg_cd_wr_en;
  int reg_cd_wr_bank;
  int reg_cd_wr_addr;
  uint32_t reg_cd_wr_data;
} msl_cdc_in_t;

typedef struct {
  int cdc_x[2 * MSL_S_MAX];
  int cdc_y[2 * MSL_S_MAX];
  int cdc_tag;
  int cdc_ted;
  int cdc_ted_valid;
  int cdc_bank_active;
} msl_cdc_out_t;

typedef struct msl_cdc_model msl_cdc_model_t;
msl_cdc_model_t *msl_cdc_create(int p);
void msl_cdc_destroy(msl_cdc_model_t *model);
void msl_cdc_step(msl_cdc_model_t *model, const msl_cdc_in_t *in, msl_cdc_out_t *out);
void msl_cdc_peek(const msl_cdc_model_t *model, int rst_n, msl_cdc_out_t *out);
int msl_cdc_latency(const msl_cdc_model_t *model);
int msl_cdc_ted_latency(const msl_cdc_model_t *model);

/* Bit-exact transforms of the cdc unit: N complex words in and out, I/Q interleaved.
   Forward takes x in natural order and gives DFT(32 x) / N. Inverse takes a spectrum
   and gives the unnormalized inverse DFT, before the output rounding. */
void msl_cdc_fft_forward(const msl_cdc_model_t *model, const int *x, int *spec);
void msl_cdc_fft_inverse(const msl_cdc_model_t *model, const int *spec, int *y);

/* Equalizer */
typedef struct {
  int rst_n;
  int cdc_x[2 * MSL_S_MAX];
  int cdc_y[2 * MSL_S_MAX];
  int cdc_tag;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_eq_mode;
  int seq_eq_init;
  int seq_eq_swap;
  int cpr_err_x[2 * MSL_G];
  int cpr_err_y[2 * MSL_G];
  int cpr_err_valid;
  int reg_eq_snap;
  int reg_eq_tap_addr;
} msl_equalizer_in_t;

typedef struct {
  uint32_t eq_tap_rdata;
  int eq_x[2 * MSL_P_MAX];
  int eq_y[2 * MSL_P_MAX];
  int eq_tag;
} msl_equalizer_out_t;

typedef struct msl_equalizer_model msl_equalizer_model_t;
msl_equalizer_model_t *msl_equalizer_create(int p);
void msl_equalizer_destroy(msl_equalizer_model_t *model);
void msl_equalizer_step(msl_equalizer_model_t *model, const msl_equalizer_in_t *in,
                        msl_equalizer_out_t *out);
void msl_equalizer_peek(const msl_equalizer_model_t *model, int rst_n, msl_equalizer_out_t *out);

/* Cycles from a block leaving eq_x/eq_y to its error on cpr_err_x/y (L_FRQ + L_CPR_ERR) */
void msl_equalizer_set_err_latency(msl_equalizer_model_t *model, int cycles);

/* ==================================================================
 * Floating-point twins of the sample-domain units
 *
 * Same ports, latencies, settings and control as the fixed models, in
 * double precision without any rounding or saturation of the datapath.
 * Samples keep the LSB units of the fixed ports, so the two can be
 * compared or chained. Range limits of the timing NCO are kept because
 * they are control behaviour.
 * ================================================================== */

typedef struct {
  int rst_n;
  double adc_xi[MSL_S_MAX];
  double adc_xq[MSL_S_MAX];
  double adc_yi[MSL_S_MAX];
  double adc_yq[MSL_S_MAX];
  int adc_valid;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_ing_apply;
} msl_ingest_fin_t;

typedef struct {
  double ing_x[2 * MSL_S_MAX];
  double ing_y[2 * MSL_S_MAX];
  int ing_valid;
  int ing_sat;
} msl_ingest_fout_t;

typedef struct msl_ingest_float msl_ingest_float_t;
msl_ingest_float_t *msl_ingest_float_create(int p);
void msl_ingest_float_destroy(msl_ingest_float_t *model);
void msl_ingest_float_step(msl_ingest_float_t *model, const msl_ingest_fin_t *in, msl_ingest_fout_t *out);
void msl_ingest_float_peek(const msl_ingest_float_t *model, int rst_n, msl_ingest_fout_t *out);

typedef struct {
  int rst_n;
  double ing_x[2 * MSL_S_MAX];
  double ing_y[2 * MSL_S_MAX];
  int ing_valid;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_tim_apply;
  int seq_tag;
  int seq_tim_loop_en;
  int seq_delay_adj;
  int seq_delay_adj_en;
  int reg_tim_delay;
  int reg_tim_phase;
  int reg_tim_load;
  double cdc_ted;
  int cdc_ted_valid;
} msl_timing_fin_t;

typedef struct {
  double tim_x[2 * MSL_S_MAX];
  double tim_y[2 * MSL_S_MAX];
  int tim_tag;
  double tim_freq_corr;
  int tim_range_err;
  /* NCO value that tim_status shows, in samples */
  double tim_delay;
} msl_timing_fout_t;

typedef struct msl_timing_float msl_timing_float_t;
msl_timing_float_t *msl_timing_float_create(int p);
void msl_timing_float_destroy(msl_timing_float_t *model);
void msl_timing_float_step(msl_timing_float_t *model, const msl_timing_fin_t *in, msl_timing_fout_t *out);
void msl_timing_float_peek(const msl_timing_float_t *model, int rst_n, msl_timing_fout_t *out);

typedef struct {
  int rst_n;
  double tim_x[2 * MSL_S_MAX];
  double tim_y[2 * MSL_S_MAX];
  int tim_tag;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int reg_cd_wr_en;
  int reg_cd_wr_bank;
  int reg_cd_wr_addr;
  uint32_t reg_cd_wr_data;
} msl_cdc_fin_t;

typedef struct {
  double cdc_x[2 * MSL_S_MAX];
  double cdc_y[2 * MSL_S_MAX];
  int cdc_tag;
  double cdc_ted;
  int cdc_ted_valid;
  int cdc_bank_active;
} msl_cdc_fout_t;

typedef struct msl_cdc_float msl_cdc_float_t;
msl_cdc_float_t *msl_cdc_float_create(int p);
void msl_cdc_float_destroy(msl_cdc_float_t *model);
void msl_cdc_float_step(msl_cdc_float_t *model, const msl_cdc_fin_t *in, msl_cdc_fout_t *out);
void msl_cdc_float_peek(const msl_cdc_float_t *model, int rst_n, msl_cdc_fout_t *out);

typedef struct {
  int rst_n;
  double cdc_x[2 * MSL_S_MAX];
  double cdc_y[2 * MSL_S_MAX];
  int cdc_tag;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_eq_mode;
  int seq_eq_init;
  int seq_eq_swap;
  double cpr_err_x[2 * MSL_G];
  double cpr_err_y[2 * MSL_G];
  int cpr_err_valid;
} msl_equalizer_fin_t;

typedef struct {
  double eq_x[2 * MSL_P_MAX];
  double eq_y[2 * MSL_P_MAX];
  int eq_tag;
} msl_equalizer_fout_t;

typedef struct msl_equalizer_float msl_equalizer_float_t;
msl_equalizer_float_t *msl_equalizer_float_create(int p);
void msl_equalizer_float_destroy(msl_equalizer_float_t *model);
void msl_equalizer_float_set_err_latency(msl_equalizer_float_t *model, int cycles);
int msl_equalizer_float_set_taps(msl_equalizer_float_t *model, int taps);
void msl_equalizer_float_step(msl_equalizer_float_t *model, const msl_equalizer_fin_t *in,
                              msl_equalizer_fout_t *out);
void msl_equalizer_float_peek(const msl_equalizer_float_t *model, int rst_n, msl_equalizer_fout_t *out);

/* Tap of the float equalizer, 1.0 is unity gain (fir 0 xx, 1 xy, 2 yx, 3 yy) */
void msl_equalizer_float_tap(const msl_equalizer_float_t *model, int fir, int tap, double *re, double *im);

/* Symbol-domain units and control */

/* ==================================================================
 * freq, cpr, frame, demap, ctrl and the chained receiver
 *
 * Same step rule as the sample-domain units. Each model also has a
 * peek that returns what the next step will return without changing
 * state, which lets the chained model close its feedback loops.
 * Ports that are not complex buses hold the raw port bits, zero
 * extended (seq_delay_adj, frq_ph and the phases are not sign
 * extended).
 * ================================================================== */

#define MSL_TDATA_WORDS_MAX ((2 * MSL_P_MAX * 6 * MSL_W_LLR) / 32)
#define MSL_TUSER_WORDS_MAX ((2 * MSL_P_MAX + 12 + 31) / 32)

/* Frequency offset */
typedef struct {
  int rst_n;
  int eq_x[2 * MSL_P_MAX];
  int eq_y[2 * MSL_P_MAX];
  int eq_tag;
  int ing_sat_eq;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_frq_mode;
} msl_freq_in_t;

typedef struct {
  int frq_x[2 * MSL_P_MAX];
  int frq_y[2 * MSL_P_MAX];
  int frq_tag;
  int frq_ph[MSL_G];
  uint32_t frq_est;
} msl_freq_out_t;

typedef struct msl_freq_model msl_freq_model_t;
msl_freq_model_t *msl_freq_create(int p);
void msl_freq_destroy(msl_freq_model_t *model);
void msl_freq_step(msl_freq_model_t *model, const msl_freq_in_t *in, msl_freq_out_t *out);
int msl_freq_loop_state(const msl_freq_model_t *model, int *values);
void msl_freq_peek(const msl_freq_model_t *model, int rst_n, msl_freq_out_t *out);

/* Shared vectoring CORDIC, angle in units of 2^-18 turn */
int msl_cordic_angle(int64_t x, int64_t y, int iterations);

/* Sine table point a (0 to 1023), scaled by 16384 */
void msl_sine_point(int a, int *cos_value, int *sin_value);

/* Carrier phase recovery */
typedef struct {
  int rst_n;
  int frq_x[2 * MSL_P_MAX];
  int frq_y[2 * MSL_P_MAX];
  int frq_tag;
  int frq_ph[MSL_G];
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
} msl_cpr_in_t;

typedef struct {
  int cpr_x[2 * MSL_P_MAX];
  int cpr_y[2 * MSL_P_MAX];
  int cpr_tag;
  int cpr_err_x[2 * MSL_G];
  int cpr_err_y[2 * MSL_G];
  int cpr_err_valid;
  uint32_t cpr_evm_err_x;
  uint32_t cpr_evm_err_y;
  uint32_t cpr_evm_ref_x;
  uint32_t cpr_evm_ref_y;
  int cpr_evm_valid;
  int cpr_phase_x;
  int cpr_phase_y;
} msl_cpr_out_t;

typedef struct msl_cpr_model msl_cpr_model_t;
msl_cpr_model_t *msl_cpr_create(int p);
void msl_cpr_destroy(msl_cpr_model_t *model);
void msl_cpr_step(msl_cpr_model_t *model, const msl_cpr_in_t *in, msl_cpr_out_t *out);
void msl_cpr_peek(const msl_cpr_model_t *model, int rst_n, msl_cpr_out_t *out);

/* L_CPR of build P, 79 + 3D */
int msl_cpr_latency(int p);

/* PCPE phase of sub-block 0 of the block now on cpr_x (pol 0) or cpr_y (pol 1), before the passes */
int msl_cpr_pcpe_phase(const msl_cpr_model_t *model, int pol);

/* PCPE (stage 0) or second pass (stage 2) phase of sub-block j of the block now on cpr_x or cpr_y */
int msl_cpr_sub_phase(const msl_cpr_model_t *model, int stage, int pol, int j);

/* PCPE-stage symbols y0 of the block now on cpr_x (pol 0) or cpr_y (pol 1), 2P parts */
const int *msl_cpr_pcpe_symbols(const msl_cpr_model_t *model, int pol);

/* Frame sync and slip correction */
typedef struct {
  int rst_n;
  int cpr_x[2 * MSL_P_MAX];
  int cpr_y[2 * MSL_P_MAX];
  int cpr_tag;
  int seq_frm_search;
  int reg_frm_loss_n;
} msl_frame_in_t;

typedef struct {
  int frm_x[2 * MSL_P_MAX];
  int frm_y[2 * MSL_P_MAX];
  int frm_tag;
  int frm_found;
  int frm_offset;
  int frm_sf_bidx;
  int frm_swap;
  int frm_locked;
  int frm_lost;
  int frm_slip_count;
  int frm_align_step;
  int frm_align_dir;
  int frm_pilot_err;
  int frm_pilot_valid;
  int frm_pevm_corr_x;
  int frm_pevm_corr_y;
  uint32_t frm_pevm_pow_x;
  uint32_t frm_pevm_pow_y;
  int frm_pevm_valid;
} msl_frame_out_t;

typedef struct msl_frame_model msl_frame_model_t;
msl_frame_model_t *msl_frame_create(int p);
void msl_frame_destroy(msl_frame_model_t *model);
void msl_frame_step(msl_frame_model_t *model, const msl_frame_in_t *in, msl_frame_out_t *out);
void msl_frame_peek(const msl_frame_model_t *model, int rst_n, msl_frame_out_t *out);

/* Frame sequences, one QPSK symbol per entry as grid signs (+1 or -1) */
typedef struct {
  int sync_re[2][MSL_SYNC_LEN];
  int sync_im[2][MSL_SYNC_LEN];
  int pilot_re[2][MSL_SF_LEN / MSL_SUB_LEN];
  int pilot_im[2][MSL_SF_LEN / MSL_SUB_LEN];
} msl_frame_seq_t;

void msl_frame_sequences(msl_frame_seq_t *seq);

/* Soft demapper and AXI4-Stream output */
typedef struct {
  int rst_n;
  int frm_x[2 * MSL_P_MAX];
  int frm_y[2 * MSL_P_MAX];
  int frm_tag;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_llr_en;
  int m_axis_tready;
} msl_demap_in_t;

typedef struct {
  int m_axis_tvalid;
  uint32_t m_axis_tdata[MSL_TDATA_WORDS_MAX];
  uint32_t m_axis_tuser[MSL_TUSER_WORDS_MAX];
  int m_axis_tlast;
  int dmp_drop;
} msl_demap_out_t;

typedef struct msl_demap_model msl_demap_model_t;
msl_demap_model_t *msl_demap_create(int p);
void msl_demap_destroy(msl_demap_model_t *model);
void msl_demap_step(msl_demap_model_t *model, const msl_demap_in_t *in, msl_demap_out_t *out);
void msl_demap_peek(const msl_demap_model_t *model, int rst_n, msl_demap_out_t *out);

/* Constellation point index to grid coordinates (odd integers) */
int msl_constellation_size(int fmt);
void msl_constellation_point(int fmt, int index, int *re, int *im);

/* Control plane: register file, sequencer, monitor and reset wrappers */
typedef struct {
  int core_rst_n;
  int core_iso;
  int bus_rst_n;
  int bus_iso;
  int psel;
  int penable;
  int pwrite;
  int paddr;
  uint32_t pwdata;
  int pstrb;
  int pprot;
  int ing_valid;
  int ing_sat;
  int tim_range_err;
  uint32_t tim_status;
  int cdc_bank_active;
  uint32_t eq_tap_rdata;
  uint32_t frq_est;
  uint32_t cpr_evm_err_x;
  uint32_t cpr_evm_err_y;
  uint32_t cpr_evm_ref_x;
  uint32_t cpr_evm_ref_y;
  int cpr_evm_valid;
  int cpr_phase_x;
  int cpr_phase_y;
  int frm_found;
  int frm_offset;
  int frm_sf_bidx;
  int frm_swap;
  int frm_locked;
  int frm_lost;
  int frm_slip_count;
  int frm_align_step;
  int frm_align_dir;
  int frm_pilot_err;
  int frm_pilot_valid;
  int frm_pevm_corr_x;
  int frm_pevm_corr_y;
  uint32_t frm_pevm_pow_x;
  uint32_t frm_pevm_pow_y;
  int frm_pevm_valid;
  int dmp_drop;
} msl_ctrl_in_t;

typedef struct {
  uint32_t prdata;
  int pready;
  int pslverr;
  int irq;
  uint32_t reg_stg_cfg[MSL_CFG_WORDS];
  int seq_ing_apply;
  int seq_tim_apply;
  int seq_tag;
  int seq_tim_loop_en;
  int seq_delay_adj;
  int seq_delay_adj_en;
  int reg_tim_delay;
  int reg_tim_phase;
  int reg_tim_load;
  int reg_cd_wr_en;
  int reg_cd_wr_bank;
  int reg_cd_wr_addr;
  uint32_t reg_cd_wr_data;
  int seq_eq_mode;
  int seq_eq_init;
  int seq_eq_swap;
  int reg_eq_snap;
  int reg_eq_tap_addr;
  int seq_frq_mode;
  int seq_frm_search;
  int reg_frm_loss_n;
  int seq_llr_en;
} msl_ctrl_out_t;

typedef struct msl_ctrl_model msl_ctrl_model_t;
msl_ctrl_model_t *msl_ctrl_create(int p);
void msl_ctrl_destroy(msl_ctrl_model_t *model);
void msl_ctrl_step(msl_ctrl_model_t *model, const msl_ctrl_in_t *in, msl_ctrl_out_t *out);
void msl_ctrl_peek(const msl_ctrl_model_t *model, int core_rst_n, int bus_rst_n,
                   msl_ctrl_out_t *out);

/* Reset wrapper, history of the sampled input */
typedef struct {
  int sync[5];
} msl_reset_sync_t;

void msl_reset_sync_init(msl_reset_sync_t *state);
void msl_reset_sync_step(msl_reset_sync_t *state, int rst_in_n, int *rst_out_n, int *iso_out);

/* Floating-point twins of the symbol-domain units, one block per call */
typedef struct msl_freq_float msl_freq_float_t;
msl_freq_float_t *msl_freq_float_create(int p);
void msl_freq_float_destroy(msl_freq_float_t *model);
void msl_freq_float_format(msl_freq_float_t *model, int format);
void msl_freq_float_block(msl_freq_float_t *model, int mode, int kc, int kp, int ki, int valid,
                          int aligned, const double *x, const double *y, double *x_out,
                          double *y_out, double *word);

/* Returns 1 with the block given msl_cpr_float_delay() calls earlier in x_out and y_out, 0 while
   filling. msl_cpr_float_pcpe gives the PCPE-stage output of that block. */
typedef struct msl_cpr_float msl_cpr_float_t;
msl_cpr_float_t *msl_cpr_float_create(int p);
void msl_cpr_float_destroy(msl_cpr_float_t *model);
int msl_cpr_float_delay(const msl_cpr_float_t *model);
int msl_cpr_float_block(msl_cpr_float_t *model, int fmt, int window, int valid, int epoch,
                        const double *x, const double *y, double *x_out, double *y_out,
                        double *phase_out);
void msl_cpr_float_pcpe(msl_cpr_float_t *model, double *x_out, double *y_out);

/* Experiment settings of the twin, never of the design */
void msl_cpr_float_set_passes(msl_cpr_float_t *model, int passes);
void msl_cpr_float_set_lift(msl_cpr_float_t *model, int fmt, int shift, int limit9);

/* LLRs in units of 1/n0, labels indexed by point */
void msl_demap_float_symbol(int fmt, const int *labels, double yi, double yq, double n0,
                            double *llr);

/* Chained receiver, ADC and APB in, LLR stream and APB response out */
typedef struct {
  int rst_n;
  int apb_rst_n;
  int adc_xi[MSL_S_MAX];
  int adc_xq[MSL_S_MAX];
  int adc_yi[MSL_S_MAX];
  int adc_yq[MSL_S_MAX];
  int adc_valid;
  int m_axis_tready;
  int psel;
  int penable;
  int pwrite;
  int paddr;
  uint32_t pwdata;
  int pstrb;
  int pprot;
} msl_rx_in_t;

typedef struct {
  int synth_freq_corr;
  int m_axis_tvalid;
  uint32_t m_axis_tdata[MSL_TDATA_WORDS_MAX];
  uint32_t m_axis_tuser[MSL_TUSER_WORDS_MAX];
  int m_axis_tlast;
  uint32_t prdata;
  int pready;
  int pslverr;
  int irq;
} msl_rx_out_t;

/* Unit boundary values of the chain in the current cycle */
typedef struct {
  msl_ctrl_out_t ctrl;
  msl_ingest_out_t ingest;
  msl_timing_out_t timing;
  msl_cdc_out_t cdc;
  msl_equalizer_out_t equalizer;
  msl_freq_out_t freq;
  msl_cpr_out_t cpr;
  msl_frame_out_t frame;
  msl_demap_out_t demap;
} msl_rx_probe_t;

typedef struct msl_rx_model msl_rx_model_t;
msl_rx_model_t *msl_rx_create(int p);
void msl_rx_destroy(msl_rx_model_t *model);
void msl_rx_step(msl_rx_model_t *model, const msl_rx_in_t *in, msl_rx_out_t *out);
const msl_rx_probe_t *msl_rx_probe(const msl_rx_model_t *model);

/* A hook sees the unit outputs of the cycle before they are routed (routed 0) and may
   replace them, then the unit inputs before the units are clocked (routed 1). Ideal-stage
   measurements put a twin or a genie in place of one unit this way. */
typedef struct {
  msl_rx_probe_t *now;
  msl_ingest_in_t *ingest;
  msl_timing_in_t *timing;
  msl_cdc_in_t *cdc;
  msl_equalizer_in_t *equalizer;
  msl_freq_in_t *freq;
  msl_cpr_in_t *cpr;
  msl_frame_in_t *frame;
  msl_demap_in_t *demap;
} msl_rx_ports_t;

typedef void (*msl_rx_hook_t)(void *context, int routed, msl_rx_ports_t *ports);
void msl_rx_set_hook(msl_rx_model_t *model, msl_rx_hook_t hook, void *context);

/* One unit boundary field as raw port values, returns the count (field numbers as the
   testbench probes: ingest x, y, control, then timing, cdc, equalizer, freq, cpr, frame,
   sequencer, staging set and the demapper drop pulse) */
int msl_rx_probe_field(const msl_rx_model_t *model, int field, int *values);

#ifdef __cplusplus
}
#endif

#endif
