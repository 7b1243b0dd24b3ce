/* Symbol-domain model self-test */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "msl_model.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

static int failures;

static void check(int ok, const char *what) {
  printf("%s %s\n", ok ? "pass" : "FAIL", what);
  if (!ok) failures++;
}

static uint64_t seed_state = 2001;

static int random_int(int low, int high) {
  seed_state = seed_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return low + (int)((seed_state >> 33) % (uint64_t)(high - low + 1));
}

/* Transmitted QPSK frame symbol n of a polarization, grid signs */
static void frame_symbol(const msl_frame_seq_t *seq, int pol, int n, int *re, int *im) {
  if (n < MSL_SYNC_LEN) {
    *re = seq->sync_re[pol][n];
    *im = seq->sync_im[pol][n];
  } else if (n % MSL_SUB_LEN == 0) {
    *re = seq->pilot_re[pol][n / MSL_SUB_LEN];
    *im = seq->pilot_im[pol][n / MSL_SUB_LEN];
  } else {
    *re = random_int(0, 1) ? 1 : -1;
    *im = random_int(0, 1) ? 1 : -1;
  }
}

/* Rotate grid signs by q quarter turns counterclockwise */
static void rotate_quarter(int *re, int *im, int q) {
  int k;
  for (k = 0; k < (q & 3); k++) {
    int t = *re;
    *re = -*im;
    *im = t;
  }
}

/* The frame search must report the injected offset, and the sequences must match the spec */
static void test_frame(int p, int offset, int swap, int quadrant) {
  msl_frame_model_t *m = msl_frame_create(p);
  msl_frame_seq_t seq;
  msl_frame_in_t in;
  msl_frame_out_t out;
  int blocks = 3 * (MSL_SF_LEN / p) + 10;
  int found = 0, found_offset = -1, found_swap = -1;
  long long symbol = -offset;
  int b, lane;
  char what[128];

  msl_frame_sequences(&seq);
  memset(&in, 0, sizeof(in));
  in.rst_n = 0;
  msl_frame_step(m, &in, &out);
  in.rst_n = 1;
  in.seq_frm_search = 1;
  in.reg_frm_loss_n = 4;
  for (b = 0; b < blocks; b++) {
    in.cpr_tag = 1 << MSL_TAG_VALID;
    for (lane = 0; lane < p; lane++, symbol++) {
      int n = (int)(((symbol % MSL_SF_LEN) + MSL_SF_LEN) % MSL_SF_LEN);
      int pol;
      for (pol = 0; pol < 2; pol++) {
        int re, im;
        int *bus = (pol ^ swap) ? in.cpr_y : in.cpr_x;
        frame_symbol(&seq, pol, n, &re, &im);
        rotate_quarter(&re, &im, quadrant + pol);
        bus[2 * lane] = re * 128;
        bus[2 * lane + 1] = im * 128;
      }
    }
    msl_frame_step(m, &in, &out);
    if (out.frm_found && !found) {
      found = 1;
      found_offset = out.frm_offset;
      found_swap = out.frm_swap;
    }
  }
  snprintf(what, sizeof(what), "frame P=%d offset %d swap %d quadrant %d found at lane %d", p,
           offset, swap, quadrant, found_offset);
  check(found && found_offset == offset % p && found_swap == swap, what);
  msl_frame_destroy(m);
}

static void test_sequences(void) {
  msl_frame_seq_t seq;
  int pol, k;
  const char *hex[2] = {"b33e44570f34144fcf151433cfbaea59", "3213b83a5fa72a74674f74eb4e9b1624"};
  int ok = 1;
  msl_frame_sequences(&seq);
  for (pol = 0; pol < 2; pol++) {
    for (k = 0; k < 128; k++) {
      int nibble_char = hex[pol][31 - k / 4];
      int nibble = nibble_char <= '9' ? nibble_char - '0' : nibble_char - 'a' + 10;
      int bit = (nibble >> (k % 4)) & 1;
      int sent = (k % 2 == 0) ? seq.sync_re[pol][k / 2] : seq.sync_im[pol][k / 2];
      if ((sent < 0) != bit) ok = 0;
    }
  }
  check(ok, "sync words equal the packed check values");
}

/* Hard decisions from the LLR signs must give the label of a noiseless point */
static void test_demap(int p) {
  msl_demap_model_t *m = msl_demap_create(p);
  msl_demap_in_t in;
  msl_demap_out_t out;
  static const int grid[4] = {128, 64, 48, 40};
  static const int bits[4] = {2, 4, 5, 6};
  static const int offsets[4] = {0, 8, 72, 232};
  int slots = p == 64 ? 5 : 6;
  int formats = p == 64 ? 3 : 4;
  int fmt, cycle, errors = 0, beats = 0;

  for (fmt = 0; fmt < formats; fmt++) {
    int points = msl_constellation_size(fmt);
    int labels[64];
    int sent[2 * MSL_P_MAX];
    int sent_queue[16][2 * MSL_P_MAX];
    int n, lane;
    memset(&in, 0, sizeof(in));
    in.rst_n = 0;
    msl_demap_step(m, &in, &out);
    in.rst_n = 1;
    in.m_axis_tready = 1;
    in.seq_llr_en = 1;
    msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_FMT_LSB, 2, (uint32_t)fmt);
    msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_DMP_SCALE_LSB + 6 * fmt, 6, 32);
    for (n = 0; n < points; n++) {
      labels[n] = n ^ (n >> 1);
      msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_DMP_LABEL_LSB + offsets[fmt] + bits[fmt] * n,
                        bits[fmt], (uint32_t)labels[n]);
    }
    for (cycle = 0; cycle < 24; cycle++) {
      in.frm_tag = (1 << MSL_TAG_VALID) | (1 << MSL_TAG_ALIGNED) | (cycle == 0 ? 1 << MSL_TAG_COMMIT : 0);
      for (lane = 0; lane < 2 * p; lane++) {
        int u, v;
        int *bus = (lane & 1) ? in.frm_y : in.frm_x;
        n = random_int(0, points - 1);
        msl_constellation_point(fmt, n, &u, &v);
        bus[2 * (lane / 2)] = u * grid[fmt];
        bus[2 * (lane / 2) + 1] = v * grid[fmt];
        sent[lane] = labels[n];
      }
      memcpy(sent_queue[cycle % 16], sent, sizeof(sent));
      msl_demap_step(m, &in, &out);
      if (out.m_axis_tvalid) {
        const int *expect = sent_queue[(cycle - 10 + 16) % 16];
        beats++;
        for (lane = 0; lane < 2 * p; lane++) {
          int i;
          for (i = 0; i < bits[fmt]; i++) {
            int pos = (lane * slots + i) * 4;
            int llr = (int)((out.m_axis_tdata[pos / 32] >> (pos % 32)) & 0xf);
            int hard = (llr & 8) ? 1 : 0;
            if (llr == 0 || hard != ((expect[lane] >> i) & 1)) errors++;
          }
        }
      }
    }
  }
  {
    char what[96];
    snprintf(what, sizeof(what), "demap P=%d hard decisions on %d beats, %d errors", p, beats,
             errors);
    check(beats == formats * 14 && errors == 0, what);
  }
  msl_demap_destroy(m);
}

/* CPR must remove a fixed carrier phase from clean QPSK up to the quadrant. The 5-bit QPSK
   estimator input leaves a bias of up to about 0.01 turn on a noiseless cloud, which is 16 LSB
   at the QPSK level, so only a wrong sign or quadrant handling fails this check. */
static void test_cpr(int p, double phase_turns) {
  msl_cpr_model_t *m = msl_cpr_create(p);
  msl_cpr_in_t in;
  msl_cpr_out_t out;
  int cycle, lane, worst = 0, blocks = 0;
  double c = cos(2 * M_PI * phase_turns), s = sin(2 * M_PI * phase_turns);
  char what[96];

  memset(&in, 0, sizeof(in));
  msl_cpr_step(m, &in, &out);
  in.rst_n = 1;
  msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_CPR_A_LSB, 3, 2);
  for (cycle = 0; cycle < 150; cycle++) {
    in.frq_tag = (1 << MSL_TAG_VALID) | (cycle == 0 ? 1 << MSL_TAG_COMMIT : 0);
    for (lane = 0; lane < p; lane++) {
      int pol;
      for (pol = 0; pol < 2; pol++) {
        int *bus = pol ? in.frq_y : in.frq_x;
        double re = random_int(0, 1) ? 128 : -128, im = random_int(0, 1) ? 128 : -128;
        bus[2 * lane] = (int)lround(re * c - im * s);
        bus[2 * lane + 1] = (int)lround(re * s + im * c);
      }
    }
    msl_cpr_step(m, &in, &out);
    if (out.cpr_tag & 1) {
      blocks++;
      for (lane = 0; lane < 2 * p; lane++) {
        int re = out.cpr_x[lane];
        int dist = abs(abs(re) - 128);
        if (dist > worst) worst = dist;
      }
    }
  }
  snprintf(what, sizeof(what), "cpr P=%d phase %.3f turn, %d blocks, worst error %d LSB", p,
           phase_turns, blocks, worst);
  check(blocks > 20 && worst <= 20, what);
  msl_cpr_destroy(m);
}

/* On a clean 32QAM or 64QAM cloud the refinement passes must bring the phase to the applied
   angle. The pass CORDIC leaves up to atan(2^-9), 20 units of 2^-16 turn, and the truncated
   estimator words turn every point of a clean cloud by a fixed amount that the window does not
   average out, so the bound is 128 units (0.7 degree). The PCPE phase alone misses it by several
   times in every case below. */
static void test_cpr_refine(int p, int fmt, double phase_turns) {
  static const int grid[4] = {MSL_GRID_QPSK, MSL_GRID_QAM16, MSL_GRID_QAM32, MSL_GRID_QAM64};
  msl_cpr_model_t *m = msl_cpr_create(p);
  msl_cpr_in_t in;
  msl_cpr_out_t out;
  int cycle, lane, worst = 0, worst_pcpe = 0, blocks = 0, pcpe[2];
  int points = msl_constellation_size(fmt);
  double c = cos(2 * M_PI * phase_turns), s = sin(2 * M_PI * phase_turns);
  char what[128];

  memset(&in, 0, sizeof(in));
  msl_cpr_step(m, &in, &out);
  in.rst_n = 1;
  msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_FMT_LSB, 2, (uint32_t)fmt);
  msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_CPR_A_LSB, 3, 2);
  for (cycle = 0; cycle < 250; cycle++) {
    in.frq_tag = (1 << MSL_TAG_VALID) | (cycle == 0 ? 1 << MSL_TAG_COMMIT : 0);
    for (lane = 0; lane < p; lane++) {
      int pol;
      for (pol = 0; pol < 2; pol++) {
        int *bus = pol ? in.frq_y : in.frq_x;
        int u, v;
        msl_constellation_point(fmt, random_int(0, points - 1), &u, &v);
        bus[2 * lane] = (int)lround(grid[fmt] * (u * c - v * s));
        bus[2 * lane + 1] = (int)lround(grid[fmt] * (u * s + v * c));
      }
    }
    pcpe[0] = msl_cpr_pcpe_phase(m, 0);
    pcpe[1] = msl_cpr_pcpe_phase(m, 1);
    msl_cpr_step(m, &in, &out);
    if (out.cpr_tag & 1) {
      int pol;
      blocks++;
      for (pol = 0; pol < 2; pol++) {
        int seen = pol ? out.cpr_phase_y : out.cpr_phase_x;
        int error = (int)lround(seen - phase_turns * 65536.0);
        int error_pcpe = (int)lround(pcpe[pol] - phase_turns * 65536.0);
        error = ((error % 16384) + 16384 + 8192) % 16384 - 8192;
        error_pcpe = ((error_pcpe % 16384) + 16384 + 8192) % 16384 - 8192;
        if (abs(error) > worst) worst = abs(error);
        if (abs(error_pcpe) > worst_pcpe) worst_pcpe = abs(error_pcpe);
      }
    }
  }
  snprintf(what, sizeof(what),
           "cpr P=%d format %d phase %.3f turn, %d blocks, worst phase error %d, PCPE %d (2^-16 turn)",
           p, fmt, phase_turns, blocks, worst, worst_pcpe);
  check(blocks > 100 && worst <= 128, what);
  msl_cpr_destroy(m);
}

/* The coarse estimator must find a constant frequency offset */
static void test_freq(int p, double cycles_per_symbol) {
  msl_freq_model_t *m = msl_freq_create(p);
  msl_freq_in_t in;
  msl_freq_out_t out;
  long long symbol = 0;
  int cycle, lane;
  double expect = cycles_per_symbol * 16777216.0;
  char what[128];

  memset(&in, 0, sizeof(in));
  msl_freq_step(m, &in, &out);
  in.rst_n = 1;
  in.seq_frq_mode = MSL_FRQ_MODE_COARSE;
  msl_cfg_set_field(in.reg_stg_cfg, MSL_CFG_FRQ_KC_LSB, 5, 3);
  for (cycle = 0; cycle < 300; cycle++) {
    in.eq_tag = (1 << MSL_TAG_VALID) | (cycle == 0 ? 1 << MSL_TAG_COMMIT : 0);
    for (lane = 0; lane < p; lane++, symbol++) {
      double angle = 2 * M_PI * cycles_per_symbol * (double)symbol;
      int pol;
      for (pol = 0; pol < 2; pol++) {
        int *bus = pol ? in.eq_y : in.eq_x;
        double re = random_int(0, 1) ? 128 : -128, im = random_int(0, 1) ? 128 : -128;
        bus[2 * lane] = (int)lround(re * cos(angle) - im * sin(angle));
        bus[2 * lane + 1] = (int)lround(re * sin(angle) + im * cos(angle));
      }
    }
    msl_freq_step(m, &in, &out);
  }
  snprintf(what, sizeof(what), "freq P=%d offset %.4f cycle/symbol, word %d, expected %.0f", p,
           cycles_per_symbol, (int)out.frq_est, expect);
  check(fabs((int)out.frq_est - expect) < 0.002 * 16777216.0, what);
  msl_freq_destroy(m);
}

/* APB timing, identification and a refused arm before the first lock */
static void test_ctrl(int p) {
  msl_ctrl_model_t *m = msl_ctrl_create(p);
  msl_ctrl_in_t in;
  msl_ctrl_out_t out;
  int cycle, ready_cycle = -1, ready_cycle_arm = -1;
  uint32_t data = 0;
  int err_arm = 0;

  memset(&in, 0, sizeof(in));
  msl_ctrl_step(m, &in, &out);
  in.core_rst_n = 1;
  in.bus_rst_n = 1;
  in.ing_valid = 1;
  for (cycle = 0; cycle < 8; cycle++) {
    in.psel = cycle >= 1 && cycle <= 4;
    in.penable = cycle >= 2 && cycle <= 4;
    in.paddr = 0x000;
    msl_ctrl_step(m, &in, &out);
    if (out.pready && ready_cycle < 0) {
      ready_cycle = cycle;
      data = out.prdata;
    }
  }
  for (cycle = 0; cycle < 8; cycle++) {
    in.psel = cycle >= 1 && cycle <= 4;
    in.penable = cycle >= 2 && cycle <= 4;
    in.pwrite = 1;
    in.pstrb = 0xf;
    in.paddr = 0x00C;
    in.pwdata = 5;
    msl_ctrl_step(m, &in, &out);
    if (out.pready && ready_cycle_arm < 0) {
      ready_cycle_arm = cycle;
      err_arm = out.pslverr;
    }
  }
  check(ready_cycle == 4 && data == 0x4D534C01u, "ctrl ID read with two wait states");
  check(ready_cycle_arm == 4 && err_arm, "ctrl arm refused before the first lock");
  msl_ctrl_destroy(m);
}

/* Reset wrapper edges as specified */
static void test_reset_sync(void) {
  msl_reset_sync_t sync;
  int edge, rst_out, iso, fall = -1, rise = -1, iso_rise = -1, iso_fall = -1;
  int prev_out = 1, prev_iso = 0;
  msl_reset_sync_init(&sync);
  for (edge = 0; edge < 10; edge++) msl_reset_sync_step(&sync, 1, &rst_out, &iso);
  prev_out = rst_out;
  prev_iso = iso;

  /* Input low in cycles 20 to 24, so first sampled low at edge 21 and high again at edge 26 */
  for (edge = 11; edge < 40; edge++) {
    msl_reset_sync_step(&sync, !(edge >= 20 && edge <= 24), &rst_out, &iso);
    if (!rst_out && prev_out) fall = edge;
    if (rst_out && !prev_out) rise = edge;
    if (iso && !prev_iso) iso_rise = edge;
    if (!iso && prev_iso) iso_fall = edge;
    prev_out = rst_out;
    prev_iso = iso;
  }
  check(iso_rise == 23 && fall == 24 && rise == 29 && iso_fall == 30,
        "reset wrapper edges e+2, e+3, r+3, r+4");
}

#ifdef __cplusplus
extern "C" {
#endif

int msl_model_symbol_self_test(void) {
  failures = 0;
  printf("symbol-domain model self-test\n");
  test_sequences();
  test_frame(128, 0, 0, 0);
  test_frame(128, 77, 0, 1);
  test_frame(64, 5, 1, 2);
  test_frame(32, 31, 0, 3);
  test_demap(128);
  test_demap(64);
  test_demap(32);
  test_cpr(128, 0.03);
  test_cpr(64, -0.07);
  test_cpr(32, 0.11);
  test_cpr_refine(128, MSL_FMT_QAM64, 0.11);
  test_cpr_refine(64, MSL_FMT_QAM32, 0.125);
  test_cpr_refine(32, MSL_FMT_QAM32, -0.04);
  test_cpr_refine(32, MSL_FMT_QAM64, 0.2);
  test_freq(128, 0.02);
  test_freq(64, -0.05);
  test_ctrl(128);
  test_reset_sync();
  printf("%d model checks failed\n", failures);
  return failures;
}

#ifdef __cplusplus
}
#endif

#ifdef MSL_STANDALONE
int main(void) { return msl_model_symbol_self_test() ? 1 : 0; }
#endif
