/* Floating-point twin EVM for tb_cpr */
#include <math.h>
#include <stdlib.h>

#include "msl_model.h"
#include "msl_model_dpi.h"

#define FLOAT_RING 16

typedef struct {
  msl_cpr_float_t *twin;
  int p;
  int ahead;
  long long count;
  int fmt[FLOAT_RING];
} float_evm_t;

static const int float_grid[4] = {MSL_GRID_QPSK, MSL_GRID_QAM16, MSL_GRID_QAM32, MSL_GRID_QAM64};
static const int float_max_coord[4] = {1, 3, 5, 7};

static int float_coord(double value, int grid, int max_coord) {
  int n = 2 * (int)floor(value / (2.0 * grid)) + 1;
  if (n > max_coord) n = max_coord;
  if (n < -max_coord) n = -max_coord;
  return n;
}

/* Error and decision power of lanes 0 to G-1 of one polarization */
static void float_lane_power(const double *bus, int fmt, int lanes, double *err_power,
                             double *ref_power) {
  int grid = float_grid[fmt];
  int lane;
  for (lane = 0; lane < lanes; lane++) {
    double re = bus[2 * lane], im = bus[2 * lane + 1];
    int n_re = float_coord(re, grid, float_max_coord[fmt]);
    int n_im = float_coord(im, grid, float_max_coord[fmt]);
    double d_re, d_im;

    /* Move a missing 32QAM corner to the nearer point */
    if (fmt == MSL_FMT_QAM32 && abs(n_re) == 5 && abs(n_im) == 5) {
      if (fabs(re) >= fabs(im))
        n_im = n_im > 0 ? 3 : -3;
      else
        n_re = n_re > 0 ? 3 : -3;
    }
    d_re = (double)grid * n_re;
    d_im = (double)grid * n_im;
    *err_power += (re - d_re) * (re - d_re) + (im - d_im) * (im - d_im);
    *ref_power += d_re * d_re + d_im * d_im;
  }
}

/* DPI */
#ifdef __cplusplus
extern "C" {
#endif

void *tb_cpr_float_new(int p) {
  float_evm_t *state = (float_evm_t *)calloc(1, sizeof(*state));
  if (!state) return NULL;
  state->twin = msl_cpr_float_create(p);
  if (!state->twin) {
    free(state);
    return NULL;
  }
  state->p = p;
  state->ahead = msl_cpr_float_delay(state->twin);
  return state;
}

/* Returns 1 with the powers of the block given 12/SB calls earlier, 0 while filling */
int tb_cpr_float_step(void *handle, int fmt, int window, int valid, int epoch,
                      const svOpenArrayHandle x, const svOpenArrayHandle y, double *err_power,
                      double *ref_power) {
  float_evm_t *state = (float_evm_t *)handle;
  int in_x[2 * MSL_P_MAX], in_y[2 * MSL_P_MAX];
  double fx[2 * MSL_P_MAX], fy[2 * MSL_P_MAX];
  double out_x[2 * MSL_P_MAX], out_y[2 * MSL_P_MAX];
  int p = state->p, k, ready, lanes;

  msl_dpi_get_ints(x, in_x, 2 * p);
  msl_dpi_get_ints(y, in_y, 2 * p);
  for (k = 0; k < 2 * p; k++) {
    fx[k] = in_x[k];
    fy[k] = in_y[k];
  }
  state->fmt[state->count % FLOAT_RING] = fmt;
  ready = msl_cpr_float_block(state->twin, fmt, window, valid, epoch, fx, fy, out_x, out_y, NULL);
  state->count++;

  *err_power = 0.0;
  *ref_power = 0.0;
  if (!ready) return 0;
  fmt = state->fmt[(state->count - 1 - state->ahead) % FLOAT_RING];
  lanes = MSL_G < p ? MSL_G : p;
  float_lane_power(out_x, fmt, lanes, err_power, ref_power);
  float_lane_power(out_y, fmt, lanes, err_power, ref_power);
  return 1;
}

#ifdef __cplusplus
}
#endif
