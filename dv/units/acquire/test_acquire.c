/* Cold start and relock of the chained receiver */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "../msl_harness.h"

#define ACQ_TARGET_SYMBOLS 2000000LL
#define ACQ_SF_RING 8
#define ACQ_RESET_CYCLES 10
#define ACQ_LINEWIDTH_HZ 200e3
#define ACQ_ESN0_DB 9.8
#define ACQ_BER_SUPERFRAMES 4
#define ACQ_PULL_IN_PPM 0.5
#define ACQ_DRAW_SEED_STEP 1009

/* Length of the NCO jitter window, never shorter than the BER count */
static long long jitter_cycles = 8192;

/* Format of a single case, QPSK unless overridden */
static int acq_format = MSL_FMT_QPSK;

/* Channel draw, which moves every seed by a fixed step */
static int acq_draw;
static int acq_draws = 8;

/* One scenario of the sweep */
typedef struct {
  const char *name;
  int p;
  double cfo_hz;
  double clock_ppm;
  double cd_span;
  double pol_theta;
  double pol_phase;
  double skew[4];
  double linewidth_hz;
  double esn0_db;
  int awgn_on;
  uint32_t seed;
  int relock;
  int slips;
  double drift_hz_per_block;
  double timing_phase;
  int twin;
} acq_case_t;

enum { RELOCK_NONE, RELOCK_FRAME, RELOCK_SIGNAL, RELOCK_TIMING };

/* Register settings of the acquisition */
static msl_harness_settings_t settings = MSL_HARNESS_SETTINGS;

typedef struct {
  long long acquire_symbols;
  long long relock_symbols;
  long long bits;
  long long errors;
  int swapped;
  int align_steps;
  int update_loop;
  int delay_min;
  int delay_max;
  double residual_ppm;
  long long pull_in;
  double jitter;
  double applied_jitter;
  double seconds;
} acq_result_t;

typedef struct {
  const acq_case_t *tc;
  int p;
  msl_geom_t geom;
  msl_rx_model_t *model;
  msl_rx_model_t *twin;
  int twin_data_on;
  uint32_t twin_data;
  int ever_locked;
  msl_channel_t *channel;
  msl_rx_in_t in;
  msl_rx_out_t out;
  msl_channel_out_t block;
  long long cycle;
  long long release;
  int rst_n;
  int adc_on;

  /* Transmitted labels per superframe position */
  int tx_label[ACQ_SF_RING][MSL_SF_LEN][2];
  int tx_payload[ACQ_SF_RING][MSL_SF_LEN];
  long long tx_sf;
  int tx_last_pos;

  /* Received stream */
  long long rx_sf;
  long long sf_offset;
  int matched;
  int counting;
  long long bits;
  long long errors;
  long long beats;
  long long first_beat;

  /* Timing NCO */
  int track_delay;
  int delay_min;
  int delay_max;
  int range_errors;
  double ted_sum;
  long long ted_count;

  /* Clock pull-in and timing jitter against the channel delay */
  long long loop_on;
  long long pull_in_end;
  int watch_pull_in;
  int watch_jitter;
  double jitter_sum;
  double jitter_square;
  double applied_sum;
  double applied_square;
  long long jitter_count;

  double cfo_hz;

  /* Sign history of the frame output for the sync-word locator */
  int sign_hist[4][2][MSL_P_MAX];
  int tag_hist[4];
} acq_bench_t;

/* Report where the X sync word sits in the frame output, against the block tags */
static void locate_sync(acq_bench_t *b) {
  static msl_frame_seq_t seq;
  static int ready;
  const msl_rx_probe_t *probe = msl_rx_probe(b->model);
  int p = b->p, k, start;
  if (!ready) {
    msl_frame_sequences(&seq);
    ready = 1;
  }
  memmove(&b->sign_hist[0], &b->sign_hist[1], sizeof(b->sign_hist[0]) * 3);
  memmove(&b->tag_hist[0], &b->tag_hist[1], sizeof(b->tag_hist[0]) * 3);
  for (k = 0; k < p; k++) {
    b->sign_hist[3][0][k] = (probe->frame.frm_x[2 * k] < 0) | ((probe->frame.frm_x[2 * k + 1] < 0) << 1);
    b->sign_hist[3][1][k] = (probe->frame.frm_y[2 * k] < 0) | ((probe->frame.frm_y[2 * k + 1] < 0) << 1);
  }
  b->tag_hist[3] = probe->frame.frm_tag;
  for (start = 0; start < p; start++) {
    int q, best = 0;
    for (q = 0; q < 4; q++) {
      int match = 0, n;
      for (n = 0; n < MSL_SYNC_LEN; n++) {
        int at = start + n, block = (4 - (MSL_SYNC_LEN + p - 1) / p - 1) + at / p;
        int bits, ref_i = seq.sync_re[0][n] < 0, ref_q = seq.sync_im[0][n] < 0, r;
        if (block < 0 || block > 3) continue;
        bits = b->sign_hist[block][0][at % p];
        for (r = 0; r < q; r++) {
          int t = ref_i;
          ref_i = !ref_q;
          ref_q = t;
        }
        match += ((bits & 1) == ref_i) + (((bits >> 1) & 1) == ref_q);
      }
      if (match > best) best = match;
    }
    if (best >= 112) {
      int tag = b->tag_hist[4 - (MSL_SYNC_LEN + p - 1) / p - 1];
      printf("    sync X at lane %d of block with index %d, aligned %d, cycle %lld\n", start,
             (tag >> MSL_TAG_BIDX_LSB) & 0xff, (tag >> MSL_TAG_ALIGNED) & 1, b->cycle);
    }
  }
}

static int fails;
static long long acquire_limit = 5 * ACQ_TARGET_SYMBOLS;
static int trace;
static int sync_trace;
static int ber_trace;

/* Proportional gain of the cold start, the build's own when negative */
static int cold_kp = -1;

/* Timing step dwell and proportional gain written after the first lock, when the integral path
   already holds the clock. The gain is committed only when it differs from that of the cold
   start. */
static uint32_t relock_dwell2 = MSL_HARNESS_RELOCK_DWELL;
static int track_kp = 2;

/* Proportional gain applied when the sequencer leaves the timing step of a cold start */
static int gear_kp = -1;

/* Single offset of the spread in GHz, all three when out of range */
static double spread_ghz = 99.0;

static void acq_check(int ok, const char *what) {
  printf("%s %s\n", ok ? "pass" : "FAIL", what);
  if (!ok) fails++;
}

/* Record the symbols of one channel block */
static void record_tx(acq_bench_t *b) {
  int k;
  for (k = 0; k < b->p; k++) {
    int pos = (b->block.info[k] >> MSL_INFO_SFPOS_LSB) & (MSL_SF_LEN - 1);
    int slot;
    if (pos < b->tx_last_pos) {
      b->tx_sf++;
      slot = (int)(b->tx_sf % ACQ_SF_RING);
      memset(b->tx_payload[slot], 0, sizeof(b->tx_payload[slot]));
    }
    b->tx_last_pos = pos;
    slot = (int)(b->tx_sf % ACQ_SF_RING);
    b->tx_label[slot][pos][0] = b->block.bits_x[k];
    b->tx_label[slot][pos][1] = b->block.bits_y[k];
    b->tx_payload[slot][pos] = b->block.info[k] & 1;
  }
}

static int beat_hard(const uint32_t *tdata, int slot_index, int slots, int bit) {
  int pos = (slot_index * slots + bit) * MSL_W_LLR + MSL_W_LLR - 1;
  return (int)((tdata[pos / 32] >> (pos % 32)) & 1);
}

/* Bit errors of one beat against one transmitted superframe */
static long long beat_errors(const acq_bench_t *b, long long tx_sf, int bidx, int bits,
                             long long *symbols) {
  int slot = (int)(((tx_sf % ACQ_SF_RING) + ACQ_SF_RING) % ACQ_SF_RING);
  const uint32_t *tdata = b->out.m_axis_tdata, *tuser = b->out.m_axis_tuser;
  long long errors = 0;
  int m, i;
  *symbols = 0;
  for (m = 0; m < 2 * b->p; m++) {
    int pos = bidx * b->p + m / 2;
    if (!((tuser[m / 32] >> (m % 32)) & 1)) continue;
    (*symbols)++;
    if (!b->tx_payload[slot][pos]) errors += bits;
    for (i = 0; i < bits; i++)
      if (beat_hard(tdata, m, b->geom.llr_slots, i) != ((b->tx_label[slot][pos][m % 2] >> i) & 1))
        errors++;
  }
  return errors;
}

/* Pair superframes at the first start after lock, then count errors of every beat */
static void count_beat(acq_bench_t *b) {
  static const int bits_of[4] = {2, 4, 5, 6};
  int lsb = 2 * b->p;
  int fmt = (int)msl_cfg_field(b->out.m_axis_tuser, lsb, 2);
  int bidx = (int)msl_cfg_field(b->out.m_axis_tuser, lsb + 2, MSL_W_BIDX);
  int sfs = (int)msl_cfg_field(b->out.m_axis_tuser, lsb + 2 + MSL_W_BIDX, 1);
  long long symbols, errors;

  b->beats++;
  if (sfs) b->rx_sf++;
  if (b->rx_sf < 0) return;
  if (!b->matched) {
    long long best = -1, best_errors = 0, candidate;
    for (candidate = b->tx_sf; candidate >= 0 && candidate > b->tx_sf - ACQ_SF_RING + 1; candidate--) {
      long long e = beat_errors(b, candidate, bidx, bits_of[fmt], &symbols);
      if (best < 0 || e < best_errors) {
        best = candidate;
        best_errors = e;
      }
    }

    /* Pair on a beat that carries payload, because sync-word blocks fit every superframe */
    if (best < 0 || symbols == 0) return;
    b->sf_offset = best - b->rx_sf;
    b->matched = 1;
  }
  if (!b->counting) return;
  errors = beat_errors(b, b->rx_sf + b->sf_offset, bidx, bits_of[fmt], &symbols);
  b->errors += errors;
  b->bits += symbols * bits_of[fmt];
}

static double residual_ppm(const acq_bench_t *b);

/* Frequency word of the receiver less the channel offset, in MHz */
static double frequency_error_mhz(acq_bench_t *b) {
  double word = (double)msl_wrap(msl_rx_probe(b->model)->freq.frq_est, 24);
  return (word / 16777216.0 * b->p * 480e6 - b->cfo_hz) / 1e6;
}

/* One clock cycle of the receiver, the sink and the channel */
static void bench_cycle(acq_bench_t *b) {
  const msl_rx_probe_t *probe;
  int k;

  b->in.rst_n = b->rst_n;
  b->in.apb_rst_n = b->rst_n;
  b->in.m_axis_tready = 1;
  b->in.adc_valid = b->adc_on;
  for (k = 0; k < b->geom.s; k++) {
    b->in.adc_xi[k] = b->adc_on ? b->block.adc[MSL_LANE_XI][k] : 0;
    b->in.adc_xq[k] = b->adc_on ? b->block.adc[MSL_LANE_XQ][k] : 0;
    b->in.adc_yi[k] = b->adc_on ? b->block.adc[MSL_LANE_YI][k] : 0;
    b->in.adc_yq[k] = b->adc_on ? b->block.adc[MSL_LANE_YQ][k] : 0;
  }
  msl_rx_step(b->model, &b->in, &b->out);
  if (b->twin) {
    msl_rx_out_t unused;
    uint32_t pwdata = b->in.pwdata;
    if (b->twin_data_on) b->in.pwdata = b->twin_data;
    msl_rx_step(b->twin, &b->in, &unused);
    b->in.pwdata = pwdata;
  }
  b->cycle++;

  /* Sink */
  if (b->out.m_axis_tvalid) {
    b->ever_locked = 1;
    if (b->first_beat < 0) b->first_beat = b->cycle;
    count_beat(b);
  }

  if (sync_trace) locate_sync(b);

  /* Watch the NCO while the timing loop runs */
  probe = msl_rx_probe(b->model);
  if (probe->timing.tim_range_err) b->range_errors++;
  if (probe->cdc.cdc_ted_valid) {
    b->ted_sum += (double)msl_wrap(probe->cdc.cdc_ted, 24);
    b->ted_count++;
  }
  if (b->track_delay) {
    int delay = (int)msl_wrap((probe->timing.tim_status >> 16) & 0x3ff, 10);
    if (delay < b->delay_min) b->delay_min = delay;
    if (delay > b->delay_max) b->delay_max = delay;
  }

  /* Watch the clock offset left after the integral path */
  if (b->watch_pull_in && ((probe->timing.tim_status >> 27) & 1)) {
    if (b->loop_on < 0) b->loop_on = b->cycle;
    if (fabs(residual_ppm(b)) > ACQ_PULL_IN_PPM) b->pull_in_end = b->cycle;
  }

  /* Compare the NCO with the channel delay of the block now entering, from the start of the BER count */
  if (b->watch_jitter && (b->counting || b->jitter_count > 0)) {
    double nco = (double)msl_wrap((probe->timing.tim_status >> 16) & 0x3ff, 10) +
                 (probe->timing.tim_status & 0xffff) / 65536.0;
    double applied = (double)msl_wrap((probe->timing.tim_status >> 16) & 0x3ff, 10) +
                     ((probe->timing.tim_status & 0xffff) >> 10) / 64.0;
    double error = nco + b->block.delay_samples, applied_error = applied + b->block.delay_samples;
    b->jitter_sum += error;
    b->jitter_square += error * error;
    b->applied_sum += applied_error;
    b->applied_square += applied_error * applied_error;
    b->jitter_count++;
  }

  /* Next block from the channel, following the synthesizer port */
  if (b->tc->drift_hz_per_block != 0.0 && b->ever_locked) {
    b->cfo_hz += b->tc->drift_hz_per_block;
    msl_channel_set(b->channel, "cfo_hz", b->cfo_hz);
  }
  msl_channel_step(b->channel, b->out.synth_freq_corr, &b->block);
  record_tx(b);
}

static void bench_step(void *bench) { bench_cycle((acq_bench_t *)bench); }

static int bench_apb(acq_bench_t *b, int write, uint32_t addr, uint32_t data, uint32_t *rdata) {
  return msl_harness_apb(&b->in, &b->out, bench_step, b, write, addr, data, rdata);
}

static int apb_errors;

static void reg_write(acq_bench_t *b, uint32_t addr, uint32_t data) {
  if (bench_apb(b, 1, addr, data, NULL)) {
    apb_errors++;
    printf("  APB write to %03x refused at cycle %lld\n", addr, b->cycle);
  }
}

static uint32_t reg_read(acq_bench_t *b, uint32_t addr) {
  uint32_t value = 0;
  if (bench_apb(b, 0, addr, 0, &value)) {
    apb_errors++;
    printf("  APB read of %03x refused at cycle %lld\n", addr, b->cycle);
  }
  return value;
}

static void run_cycles(acq_bench_t *b, long long count) {
  while (count-- > 0) bench_cycle(b);
}

static uint32_t timing_kp(int p) { return msl_harness_timing_kp(p, cold_kp); }

static void bus_write(void *bench, uint32_t addr, uint32_t data) {
  reg_write((acq_bench_t *)bench, addr, data);
}

static uint32_t bus_read(void *bench, uint32_t addr) { return reg_read((acq_bench_t *)bench, addr); }

static void bus_run(void *bench, long long count) { run_cycles((acq_bench_t *)bench, count); }

/* Acquisition settings, written the way software programs the receiver */
static void program_receiver(acq_bench_t *b) {
  msl_harness_bus_t bus = {b, bus_write, bus_read, bus_run};
  msl_harness_start_t start;

  if (reg_read(b, MSL_ID) != MSL_ID_VALUE) acq_check(0, "ID register");

  start.p = b->p;
  start.geom = &b->geom;
  start.channel = msl_channel_config(b->channel);
  start.cd_span = b->tc->cd_span;
  start.skew = b->tc->skew;
  start.mode = (uint32_t)acq_format | (2u << 4);
  start.llr_scale = 16u | (16u << 8) | (16u << 16) | (16u << 24);
  start.timing_kp = timing_kp(b->p);
  msl_harness_program(&bus, &start, &settings);
}

/* Print the loop states and the equalizer output spread */
static void trace_state(acq_bench_t *b) {
  const msl_rx_probe_t *probe = msl_rx_probe(b->model);
  double power = 0, fourth = 0;
  int k, n = 2 * b->p;
  for (k = 0; k < b->p; k++) {
    double r2 = (double)probe->equalizer.eq_x[2 * k] * probe->equalizer.eq_x[2 * k] +
                (double)probe->equalizer.eq_x[2 * k + 1] * probe->equalizer.eq_x[2 * k + 1];
    double s2 = (double)probe->equalizer.eq_y[2 * k] * probe->equalizer.eq_y[2 * k] +
                (double)probe->equalizer.eq_y[2 * k + 1] * probe->equalizer.eq_y[2 * k + 1];
    power += r2 + s2;
    fourth += r2 * r2 + s2 * s2;
  }
  power /= n;
  fourth /= n;
  printf("    mean timing error %.1f over %lld blocks\n", b->ted_sum / (b->ted_count + 1e-9), b->ted_count);
  b->ted_sum = 0;
  b->ted_count = 0;
  printf("    cycle %lld: D %d mu %u ted %d corr %d eq power %.0f spread %.3f frq %d cpr %d/%d\n",
         b->cycle, (int)msl_wrap((probe->timing.tim_status >> 16) & 0x3ff, 10),
         probe->timing.tim_status & 0xffff, (int)msl_wrap(probe->cdc.cdc_ted, 24),
         (int)msl_wrap(probe->timing.tim_freq_corr, 24), power,
         power > 0 ? sqrt(fourth / (power * power) - 1.0) : 0.0,
         (int)msl_wrap(probe->freq.frq_est, 24), probe->cpr.cpr_phase_x, probe->cpr.cpr_phase_y);
}

static int step_of(acq_bench_t *b) {
  return (int)(reg_read(b, MSL_SEQ_STATUS) & MSL_SEQ_STATUS_STEP_MASK);
}

static long long symbols_since(const acq_bench_t *b, long long start) { return (b->cycle - start) * b->p; }

/* Run until the first valid LLR beat after start, polling the sequencer step; -1 on a miss */
static long long wait_first_beat(acq_bench_t *b, long long start, long long limit_symbols) {
  int last = -1;
  b->first_beat = -1;
  while (b->first_beat < 0) {
    int step;
    if (symbols_since(b, start) > limit_symbols) return -1;
    run_cycles(b, 128);
    step = step_of(b);
    if (trace && (b->cycle / 128) % trace == 0) {
      int fir, tap;
      trace_state(b);
      reg_write(b, MSL_CMD, MSL_CMD_EQ_SNAP);
      for (fir = 0; fir < 4; fir += 3) {
        printf("    taps %s:", fir ? "yy" : "xx");
        for (tap = 0; tap < b->geom.eq_taps; tap++) {
          uint32_t word;
          reg_write(b, MSL_EQ_TAP_ADDR, (uint32_t)(fir * b->geom.eq_taps + tap));
          word = reg_read(b, MSL_EQ_TAP_DATA);
          printf(" %d%+di", (int16_t)(word & 0xffff), (int16_t)(word >> 16));
        }
        printf("\n");
      }
    }
    if (step != last && last == 2 && step == 3 && gear_kp >= 0 && !b->ever_locked) {
      reg_write(b, MSL_CFG_TIM, (uint32_t)gear_kp | (settings.tim_ki << 8));
      reg_write(b, MSL_CMD, MSL_CMD_APPLY_NOW);
      printf("  proportional gain shift %d applied at cycle %lld\n", gear_kp, b->cycle);
    }
    if (step != last) {
      uint32_t frame = reg_read(b, MSL_FRM_STATUS), timing = reg_read(b, MSL_TIM_STATUS);
      uint32_t align = reg_read(b, MSL_MON_ALIGN), loss = reg_read(b, MSL_MON_LOCK_LOSS);
      uint32_t timeout = reg_read(b, MSL_MON_TIMEOUT);
      printf("  step %d after %lld symbols (frequency word %d, frame offset %u swap %u, delay %d, "
             "%u alignment steps, %u losses, %u timeouts)\n",
             step, symbols_since(b, start), (int)msl_wrap(msl_rx_probe(b->model)->freq.frq_est, 24),
             (frame & MSL_FRM_STATUS_OFFSET_MASK) >> MSL_FRM_STATUS_OFFSET_SHIFT,
             (frame & MSL_FRM_STATUS_SWAP) ? 1u : 0u, (int)msl_wrap((timing >> 16) & 0x3ff, 10), align,
             loss, timeout);
    }
    last = step;
  }
  return (b->first_beat - start) * b->p;
}

/* Count bit errors over whole superframes of locked traffic */
static void measure_ber(acq_bench_t *b, int superframes, long long *bits, long long *errors) {
  b->matched = 0;
  b->rx_sf = -1;
  b->counting = 0;
  run_cycles(b, 2 * b->geom.blocks_per_sf);
  b->bits = 0;
  b->errors = 0;
  b->counting = 1;
  run_cycles(b, (long long)superframes * b->geom.blocks_per_sf);
  b->counting = 0;
  *bits = b->bits;
  *errors = b->errors;
}

static acq_bench_t *bench_new(const acq_case_t *tc) {
  acq_bench_t *b = (acq_bench_t *)calloc(1, sizeof(*b));
  msl_channel_cfg_t cfg;
  int k;
  if (!b) return NULL;
  b->tc = tc;
  b->p = tc->p;
  if (msl_geom_init(&b->geom, tc->p) != 0) return NULL;
  msl_channel_defaults(&cfg, tc->p);
  cfg.seed = tc->seed + (uint32_t)(acq_draw * ACQ_DRAW_SEED_STEP);
  cfg.cd_ps_nm = msl_harness_span_dispersion(tc->p, tc->cd_span);
  cfg.pol_theta = tc->pol_theta;
  cfg.pol_phase = tc->pol_phase;
  for (k = 0; k < 4; k++) cfg.skew[k] = tc->skew[k] + tc->timing_phase;
  cfg.cfo_hz = tc->cfo_hz;
  cfg.clock_ppm = tc->clock_ppm;
  cfg.linewidth_hz = tc->linewidth_hz;
  cfg.awgn_on = tc->awgn_on;
  cfg.esn0_db = tc->esn0_db;
  cfg.format = acq_format;
  b->model = msl_rx_create(tc->p);
  if (tc->twin) b->twin = msl_rx_create(tc->p);
  b->channel = msl_channel_create(&cfg);
  if (!b->model || !b->channel) return NULL;
  b->tx_sf = -1;
  b->tx_last_pos = MSL_SF_LEN;
  b->rx_sf = -1;
  b->first_beat = -1;
  b->delay_min = 1 << 20;
  b->delay_max = -(1 << 20);
  b->loop_on = -1;
  b->pull_in_end = -1;
  b->cfo_hz = tc->cfo_hz;
  b->adc_on = 1;
  msl_channel_step(b->channel, 0, &b->block);
  record_tx(b);
  return b;
}

static void bench_free(acq_bench_t *b) {
  if (!b) return;
  if (b->model) msl_rx_destroy(b->model);
  if (b->twin) msl_rx_destroy(b->twin);
  if (b->channel) msl_channel_destroy(b->channel);
  free(b);
}

/* Move every lane of the channel by the same delay, a whole-symbol slip for two samples */
static void channel_slip(acq_bench_t *b, double samples) {
  static const char *const lane_name[4] = {"skew_xi", "skew_xq", "skew_yi", "skew_yq"};
  int k;
  for (k = 0; k < 4; k++)
    msl_channel_set(b->channel, lane_name[k], b->tc->skew[k] + b->tc->timing_phase + samples);
}

static double residual_ppm(const acq_bench_t *b) {
  const msl_channel_cfg_t *cfg = msl_channel_config(b->channel);
  return cfg->clock_ppm + cfg->synth_ppm_per_lsb * (double)msl_wrap(b->out.synth_freq_corr, MSL_W_FCORR);
}

static int same_ints(const int *a, const int *b, int count) { return !memcmp(a, b, sizeof(int) * count); }

/* Update loop of the locked equalizer. Both models commit a covariance window at the same
   superframe, the twin a different one, so only the carrier phase and the DD error of blocks from
   the boundary on differ. The commit block leaves the equalizer in cycle t1, and the first
   equalizer output that differs between the models comes from taps that include its error.
   Returns the cycles from t1 to that output, or -1. */
static int measure_update_loop(acq_bench_t *b) {
  uint32_t mode = MSL_FMT_QPSK | (2u << 4), sf;
  long long t1 = -1, start;
  int m = 2 * b->p;

  b->twin_data = MSL_FMT_QPSK | (0u << 4);
  b->twin_data_on = 1;
  reg_write(b, MSL_CFG_MODE, mode);
  b->twin_data_on = 0;
  sf = reg_read(b, MSL_SF_COUNT);
  reg_write(b, MSL_COMMIT_SF, sf + 2);
  start = b->cycle;
  while (b->cycle - start < 4 * b->geom.blocks_per_sf) {
    const msl_rx_probe_t *a, *z;
    bench_cycle(b);
    a = msl_rx_probe(b->model);
    z = msl_rx_probe(b->twin);
    if (t1 < 0 && ((a->equalizer.eq_tag >> MSL_TAG_COMMIT) & 1)) {
      t1 = b->cycle;
      printf("  commit block of superframe %u leaves the equalizer\n", sf + 2);
    }
    if (!same_ints(a->equalizer.eq_x, z->equalizer.eq_x, m) ||
        !same_ints(a->equalizer.eq_y, z->equalizer.eq_y, m))
      return t1 < 0 ? -1 : (int)(b->cycle - t1);
  }
  return -1;
}

/* Cold start, BER, then the relock and slip cases of the scenario */
static int acq_run(const acq_case_t *tc, acq_result_t *r) {
  acq_bench_t *b = bench_new(tc);
  clock_t begin = clock();
  long long limit = acquire_limit;
  uint32_t value;
  char what[160];
  int before = fails;

  memset(r, 0, sizeof(*r));
  r->relock_symbols = -1;
  if (!b) {
    acq_check(0, "chained model and channel created");
    return 1;
  }
  printf("%s: P = %d, offset %+.2f GHz, clock %+.0f ppm, dispersion %.0f%% of the span, "
         "polarization %.2f rad\n",
         tc->name, tc->p, tc->cfo_hz / 1e9, tc->clock_ppm, 100 * tc->cd_span, tc->pol_theta);

  /* Reset, program and start */
  b->rst_n = 0;
  run_cycles(b, ACQ_RESET_CYCLES);
  b->rst_n = 1;
  b->release = b->cycle;
  program_receiver(b);
  b->track_delay = 1;
  b->watch_pull_in = 1;

  /* Cold start */
  r->acquire_symbols = wait_first_beat(b, b->release, limit);
  if (r->acquire_symbols < 0) {
    printf("  no valid LLR within %lld symbols\n", limit);
    sprintf(what, "%s: valid LLRs within %lld symbols", tc->name, ACQ_TARGET_SYMBOLS);
    acq_check(0, what);
    r->acquire_symbols = -limit;
    r->seconds = (double)(clock() - begin) / CLOCKS_PER_SEC;
    bench_free(b);
    return fails - before;
  }
  b->watch_pull_in = 0;
  printf("  frequency error %.1f MHz at the first beat\n", frequency_error_mhz(b));
  if (b->loop_on < 0) r->pull_in = -1;
  else r->pull_in = b->pull_in_end < b->loop_on ? 0 : (b->pull_in_end - b->loop_on + 1) * b->p;
  printf("  first valid LLR beat %lld symbols after reset release, clock within %.1f ppm %lld symbols "
         "after the loop started\n",
         r->acquire_symbols, ACQ_PULL_IN_PPM, r->pull_in);
  sprintf(what, "%s: cold start within %lld symbols (%lld)", tc->name, ACQ_TARGET_SYMBOLS,
          r->acquire_symbols);
  acq_check(r->acquire_symbols <= ACQ_TARGET_SYMBOLS, what);

  /* Shorten the timing step for relocks and commit the tracking gain */
  {
    msl_harness_bus_t bus = {b, bus_write, bus_read, bus_run};
    long long sf = msl_harness_track(&bus, relock_dwell2, &settings, track_kp, timing_kp(b->p));
    if (sf >= 0) printf("  proportional gain shift %d committed at superframe %u\n", track_kp, (uint32_t)sf);
  }

  /* Bit errors of each superframe from lock, on request */
  if (ber_trace > 0) {
    int sf;
    for (sf = 0; sf < ber_trace; sf++) {
      long long bits = 0, errors = 0;
      b->matched = sf > 0;
      b->counting = 1;
      b->bits = 0;
      b->errors = 0;
      if (sf == 0) b->rx_sf = -1;
      run_cycles(b, b->geom.blocks_per_sf);
      b->counting = 0;
      bits = b->bits;
      errors = b->errors;
      printf("  superframe %d after lock: %lld bit errors in %lld bits, residual clock %.3f ppm, frequency error "
             "%.1f MHz\n",
             sf, errors, bits, residual_ppm(b), frequency_error_mhz(b));
    }
  }

  /* Locked traffic */
  b->watch_jitter = 1;
  measure_ber(b, ACQ_BER_SUPERFRAMES, &r->bits, &r->errors);

  /* Keep the jitter window open past the BER count. The timing loop has a natural period of 1,500
     to 2,100 cycles, so a window of a few superframes reads low and scatters. */
  if (b->jitter_count < jitter_cycles) run_cycles(b, jitter_cycles - b->jitter_count);
  b->watch_jitter = 0;
  if (b->jitter_count > 1) {
    double mean = b->jitter_sum / b->jitter_count, applied_mean = b->applied_sum / b->jitter_count;
    r->jitter = sqrt(fmax(b->jitter_square / b->jitter_count - mean * mean, 0.0));
    r->applied_jitter = sqrt(fmax(b->applied_square / b->jitter_count - applied_mean * applied_mean, 0.0));
  }
  printf("  NCO against the channel delay: %.5f sample rms, %.5f with the 6-bit phase, over %lld cycles\n",
         r->jitter, r->applied_jitter, b->jitter_count);
  value = reg_read(b, MSL_FRM_STATUS);
  r->swapped = (value & MSL_FRM_STATUS_SWAP) != 0;
  r->residual_ppm = residual_ppm(b);
  printf("  %lld bit errors in %lld bits, swap %d, residual clock %.3f ppm, NCO delay %d to %d\n",
         r->errors, r->bits, r->swapped, r->residual_ppm, b->delay_min, b->delay_max);
  sprintf(what, "%s: BER of both polarizations below 1e-2 after lock", tc->name);
  acq_check(r->bits > 0 && r->errors * 100 < r->bits, what);
  sprintf(what, "%s: integral path takes up the clock offset (%.3f ppm left)", tc->name, r->residual_ppm);
  acq_check(fabs(r->residual_ppm) < 0.5, what);
  sprintf(what, "%s: NCO delay %d to %d stays inside -32 to S + 31 without a range error", tc->name,
          b->delay_min, b->delay_max);
  acq_check(b->delay_min > -32 && b->delay_max < b->geom.s + 31 && b->range_errors == 0, what);

  /* Equalizer update loop, with a large DD step committed first so one changed error moves the output */
  if (b->twin) {
    uint32_t sf, status;
    long long wait_start = b->cycle;
    reg_write(b, MSL_CFG_EQ, settings.mu_cma | (settings.mu_rde << 8) | (1u << 16));
    sf = reg_read(b, MSL_SF_COUNT);
    reg_write(b, MSL_COMMIT_SF, sf + 2);
    do {
      run_cycles(b, 32);
      status = reg_read(b, MSL_COMMIT_STATUS);
    } while ((status & (MSL_COMMIT_STATUS_PENDING | MSL_COMMIT_STATUS_STAGED | MSL_COMMIT_STATUS_TRAVEL)) &&
             b->cycle - wait_start < 8 * b->geom.blocks_per_sf);
    printf("  DD step code 1 committed at superframe %u\n", sf + 2);
    r->update_loop = measure_update_loop(b);
    printf("  equalizer update loop %d cycles, output block to the first output block on new taps\n",
           r->update_loop);
    sprintf(what, "%s: equalizer update loop measured and at most 64 cycles (%d)", tc->name, r->update_loop);
    acq_check(r->update_loop > 0 && r->update_loop <= 64, what);
  }

  /* Forced relock */
  if (tc->relock != RELOCK_NONE) {
    long long start;
    uint32_t losses;
    if (tc->relock == RELOCK_FRAME) {
      msl_channel_set(b->channel, "frame_on", 0);
      while (!msl_rx_probe(b->model)->frame.frm_lost && symbols_since(b, b->release) < 40 * ACQ_TARGET_SYMBOLS)
        bench_cycle(b);
      msl_channel_set(b->channel, "frame_on", 1);
    } else if (tc->relock == RELOCK_SIGNAL) {
      b->adc_on = 0;
      run_cycles(b, 64);
      b->adc_on = 1;
    } else {
      reg_write(b, MSL_TIM_DELAY, (uint32_t)(b->geom.s + 31));
      reg_write(b, MSL_CMD, MSL_CMD_TIM_LOAD);
    }
    start = b->cycle;
    printf("  forced loss at cycle %lld\n", start);
    while (msl_rx_probe(b->model)->ctrl.seq_llr_en && b->cycle - start < 4 * b->geom.blocks_per_sf)
      bench_cycle(b);
    run_cycles(b, 256);
    r->relock_symbols = wait_first_beat(b, start, limit);
    losses = reg_read(b, MSL_MON_LOCK_LOSS);
    value = reg_read(b, MSL_MON_RELOCK);
    printf("  relock %lld symbols after the loss, %u loss events, %u relocks, frequency error %.1f MHz\n",
           r->relock_symbols, losses, value, frequency_error_mhz(b));
    if (tc->relock == RELOCK_TIMING) {
      printf("  %d range errors, NCO delay now %d\n", b->range_errors,
             (int)msl_wrap((msl_rx_probe(b->model)->timing.tim_status >> 16) & 0x3ff, 10));
      sprintf(what, "%s: the forced loss ends in a timing range error", tc->name);
      acq_check(b->range_errors > 0, what);
    }
    sprintf(what, "%s: relock within %lld symbols (%lld)", tc->name, ACQ_TARGET_SYMBOLS,
            r->relock_symbols);
    acq_check(r->relock_symbols >= 0 && r->relock_symbols <= ACQ_TARGET_SYMBOLS && losses >= 1 &&
                  value >= 1,
              what);
    if (r->relock_symbols >= 0) {
      long long bits, errors;
      measure_ber(b, 2, &bits, &errors);
      printf("  after relock: %lld bit errors in %lld bits\n", errors, bits);
      sprintf(what, "%s: BER below 1e-2 after relock", tc->name);
      acq_check(bits > 0 && errors * 100 < bits, what);
    }
  }

  /* One-symbol slips in each direction */
  if (tc->slips) {
    int direction;
    for (direction = 0; direction < 2; direction++) {
      uint32_t steps_before = reg_read(b, MSL_MON_ALIGN), steps;
      long long start, back, bits, errors;
      double shift = direction ? 0.0 : 2.0;
      channel_slip(b, shift);
      start = b->cycle;
      printf("  channel delay set to %+.0f samples at cycle %lld\n", shift, start);
      while (msl_rx_probe(b->model)->ctrl.seq_llr_en && b->cycle - start < 6 * b->geom.blocks_per_sf)
        bench_cycle(b);
      if (msl_rx_probe(b->model)->ctrl.seq_llr_en) {
        printf("  LLRs still valid %lld cycles after the slip\n", b->cycle - start);
        back = -1;
      } else {
        printf("  LLRs invalid %lld cycles after the slip\n", b->cycle - start);
        back = wait_first_beat(b, start, 40LL * MSL_SF_LEN);
      }
      steps = reg_read(b, MSL_MON_ALIGN);
      printf("  LLRs back after %lld symbols, %u alignment steps\n", back, steps - steps_before);
      measure_ber(b, 2, &bits, &errors);
      printf("  after the slip: %lld bit errors in %lld bits\n", errors, bits);
      sprintf(what, "%s: slip %s corrected by one alignment step", tc->name,
              direction ? "back" : "late");
      acq_check(back >= 0 && steps - steps_before == 1 && bits > 0 && errors * 100 < bits, what);
      r->align_steps += (int)(steps - steps_before);
    }
  }

  r->delay_min = b->delay_min;
  r->delay_max = b->delay_max;
  r->seconds = (double)(clock() - begin) / CLOCKS_PER_SEC;
  sprintf(what, "%s: no APB transfer refused", tc->name);
  acq_check(apb_errors == 0, what);
  printf("  %.1f s of model time\n", r->seconds);
  bench_free(b);
  return fails - before;
}

/* Impaired acceptance channel of a build at one carrier offset */
static acq_case_t impaired_case(int p, double cfo_hz) {
  acq_case_t tc;
  memset(&tc, 0, sizeof(tc));
  tc.name = "cold";
  tc.p = p;
  tc.cfo_hz = cfo_hz;
  tc.clock_ppm = 20.0;
  tc.cd_span = 1.0;
  tc.pol_theta = 0.6;
  tc.pol_phase = 1.1;
  tc.skew[0] = 0.0;
  tc.skew[1] = 0.25;
  tc.skew[2] = -0.375;
  tc.skew[3] = 0.125;
  tc.linewidth_hz = ACQ_LINEWIDTH_HZ;
  tc.esn0_db = ACQ_ESN0_DB;
  tc.awgn_on = 1;
  tc.seed = (uint32_t)(p * 7 + (int)(cfo_hz / 1e8) + 1000);
  tc.relock = RELOCK_FRAME;
  return tc;
}

/* Override one setting or channel field by name, returns 0 or -1 */
static int acq_override(acq_case_t *tc, const char *text) {
  char name[64];
  double value;
  int k;
  if (sscanf(text, "%63[^=]=%lf", name, &value) != 2) return -1;
  if (!strcmp(name, "cfo")) tc->cfo_hz = value * 1e9;
  else if (!strcmp(name, "ppm")) tc->clock_ppm = value;
  else if (!strcmp(name, "cd")) tc->cd_span = value;
  else if (!strcmp(name, "theta")) tc->pol_theta = value;
  else if (!strcmp(name, "esn0")) tc->esn0_db = value;
  else if (!strcmp(name, "awgn")) tc->awgn_on = (int)value;
  else if (!strcmp(name, "linewidth")) tc->linewidth_hz = value;
  else if (!strcmp(name, "relock")) tc->relock = (int)value;
  else if (!strcmp(name, "slips")) tc->slips = (int)value;
  else if (!strcmp(name, "drift")) tc->drift_hz_per_block = value;
  else if (!strcmp(name, "seed")) tc->seed = (uint32_t)value;
  else if (!strcmp(name, "trace")) trace = (int)value;
  else if (!strcmp(name, "limit")) acquire_limit = (long long)value;
  else if (!strcmp(name, "twin")) tc->twin = (int)value;
  else if (!strcmp(name, "sync_trace")) sync_trace = (int)value;
  else if (!strcmp(name, "ber_trace")) ber_trace = (int)value;
  else if (!strcmp(name, "relock_dwell2")) relock_dwell2 = (uint32_t)value;
  else if (!strcmp(name, "track_kp")) track_kp = (int)value;
  else if (!strcmp(name, "gear_kp")) gear_kp = (int)value;
  else if (!strcmp(name, "spread_cfo")) spread_ghz = value;
  else if (!strcmp(name, "draw")) acq_draw = (int)value;
  else if (!strcmp(name, "draws")) acq_draws = (int)value;
  else if (!strcmp(name, "jitter_cycles")) jitter_cycles = (long long)value;
  else if (!strcmp(name, "tau")) tc->timing_phase = value;
  else if (!strcmp(name, "format")) acq_format = (int)value;
  else if (!strcmp(name, "kp")) cold_kp = (int)value;
  else if (!strcmp(name, "ki")) settings.tim_ki = (uint32_t)value;
  else if (!strcmp(name, "mu_cma")) settings.mu_cma = (uint32_t)value;
  else if (!strcmp(name, "mu_rde")) settings.mu_rde = (uint32_t)value;
  else if (!strcmp(name, "mu_dd")) settings.mu_dd = (uint32_t)value;
  else if (!strcmp(name, "kc")) settings.frq_kc = (uint32_t)value;
  else if (!strcmp(name, "fkp")) settings.frq_kp = (uint32_t)value;
  else if (!strcmp(name, "fki")) settings.frq_ki = (uint32_t)value;
  else if (sscanf(name, "dwell%d", &k) == 1 && k >= 1 && k <= 8) settings.dwell[k] = (uint32_t)value;
  else if (sscanf(name, "timeout%d", &k) == 1 && k >= 1 && k <= 8) settings.timeout[k] = (uint32_t)value;
  else return -1;
  return 0;
}

static void print_row(const acq_case_t *tc, const acq_result_t *r) {
  char acquire[32], relock[32], ber[32];
  if (r->acquire_symbols < 0) sprintf(acquire, "miss (over %lld)", -r->acquire_symbols);
  else sprintf(acquire, "%lld", r->acquire_symbols);
  if (tc->relock == RELOCK_NONE || r->acquire_symbols < 0) sprintf(relock, "not run");
  else if (r->relock_symbols < 0) sprintf(relock, "miss");
  else sprintf(relock, "%lld", r->relock_symbols);
  if (r->bits > 0) sprintf(ber, "%.2e", (double)r->errors / r->bits);
  else sprintf(ber, "none");
  printf("ROW | %s | %s | %+.1f GHz | %s | %s | %s | %lld | %.4f | %.4f | %.0f s |\n",
         tc->p == 128 ? "large" : tc->p == 64 ? "small" : "P = 32", tc->name, tc->cfo_hz / 1e9, acquire, relock,
         ber, r->pull_in, r->jitter, r->applied_jitter, r->seconds);
}

#ifdef __cplusplus
extern "C" {
#endif

/* Relock after a range error, forced by loading the NCO at the upper edge of its range */
static void run_range(int p) {
  acq_case_t tc = impaired_case(p, -2.5e9);
  acq_result_t r;
  tc.name = "timing";
  tc.relock = RELOCK_TIMING;
  acq_run(&tc, &r);
  print_row(&tc, &r);
}

/* X and Y exchanged by the channel, which the frame unit must find and swap back once */
static void run_exchanged(int p) {
  acq_case_t tc = impaired_case(p, 0.0);
  acq_result_t r;
  tc.name = "exchanged";
  tc.pol_theta = M_PI / 2;
  tc.relock = RELOCK_NONE;
  acq_run(&tc, &r);
  print_row(&tc, &r);
  acq_check(r.swapped, "exchanged: X and Y found exchanged and swapped back");
}

/* Cold starts over several channel draws at each offset, with the slowest and the worst BER */
static void run_spread(int p, const double *offsets, int count) {
  int first_draw = acq_draw, k, draw;
  for (k = 0; k < count; k++) {
    long long fastest = -1, slowest = -1, slowest_pull_in = -1;
    double worst_ber = 0.0, worst_jitter = 0.0, worst_applied = 0.0;
    if (fabs(spread_ghz) < 10.0 && fabs(offsets[k] / 1e9 - spread_ghz) > 1e-6) continue;
    for (draw = first_draw; draw < first_draw + acq_draws; draw++) {
      acq_case_t tc = impaired_case(p, offsets[k]);
      acq_result_t r;
      char name[32];
      long long symbols;
      acq_draw = draw;
      sprintf(name, "draw %d", draw);
      tc.name = name;
      tc.relock = RELOCK_NONE;
      acq_run(&tc, &r);
      print_row(&tc, &r);
      symbols = r.acquire_symbols < 0 ? -r.acquire_symbols : r.acquire_symbols;
      if (symbols > slowest) slowest = symbols;
      if (r.acquire_symbols >= 0 && (fastest < 0 || r.acquire_symbols < fastest)) fastest = r.acquire_symbols;
      if (r.pull_in > slowest_pull_in) slowest_pull_in = r.pull_in;
      if (r.bits == 0) worst_ber = 1.0;
      else if ((double)r.errors / r.bits > worst_ber) worst_ber = (double)r.errors / r.bits;
      if (r.jitter > worst_jitter) worst_jitter = r.jitter;
      if (r.applied_jitter > worst_applied) worst_applied = r.applied_jitter;
    }
    printf("SPREAD | %s | %+.1f GHz | %d | %lld | %lld | %lld | %.2e | %.4f | %.4f |\n",
           p == 128 ? "large" : p == 64 ? "small" : "P = 32", offsets[k] / 1e9, acq_draws, fastest, slowest,
           slowest_pull_in, worst_ber, worst_jitter, worst_applied);
  }
  acq_draw = first_draw;
}

/* Root-raised-cosine pulse, roll-off 0.1, time in symbols */
static double rrc_pulse(double t) {
  const double beta = 0.1;
  double x = 4.0 * beta * t;
  if (fabs(t) < 1e-9) return 1.0 - beta + 4.0 * beta / M_PI;
  if (fabs(fabs(x) - 1.0) < 1e-9)
    return beta / sqrt(2.0) * ((1 + 2 / M_PI) * sin(M_PI / (4 * beta)) + (1 - 2 / M_PI) * cos(M_PI / (4 * beta)));
  return (sin(M_PI * t * (1 - beta)) + x * cos(M_PI * t * (1 + beta))) / (M_PI * t * (1 - x * x));
}

#define INTERP_SYMBOLS 4096
#define INTERP_SPAN 40
#define INTERP_RMS 100.0

/* Band-limited test signal of one real lane at a position in samples */
static double interp_signal(const double *symbols, double position) {
  double t = position / 2.0, sum = 0.0;
  int k, centre = (int)floor(t);
  for (k = centre - INTERP_SPAN; k <= centre + INTERP_SPAN; k++)
    if (k >= 0 && k < INTERP_SYMBOLS) sum += symbols[k] * rrc_pulse(t - k);
  return sum;
}

/* Farrow interpolator of the bit-exact model and its twin against an ideal fractional delay */
static void run_interp(void) {
  const int p = 32, s = 64, blocks = 48, first = 16;
  static double symbols[4][INTERP_SYMBOLS];
  static double ideal[4][64][48 * 64];
  static double fixed_out[64][4][48 * 64];
  static double twin_out[64][4][48 * 64];
  double signal = 0.0, worst_fixed = -200.0, worst_twin = -200.0, worst_step = -200.0, scale;
  double zero_twin = 0.0, worst_gap = -200.0;
  uint64_t state = 12345;
  int lane, u, c, n, k;

  /* Random QPSK levels per real lane */
  for (lane = 0; lane < 4; lane++)
    for (k = 0; k < INTERP_SYMBOLS; k++) {
      state = state * 6364136223846793005ULL + 1442695040888963407ULL;
      symbols[lane][k] = (state >> 63) ? 1.0 : -1.0;
    }
  for (n = 0; n < 4096; n++) signal += interp_signal(symbols[0], 200.0 + n) * interp_signal(symbols[0], 200.0 + n);
  scale = INTERP_RMS / sqrt(signal / 4096);
  printf("interp: P = %d, RRC roll-off 0.1 at two samples per symbol, %.0f LSB rms per real lane\n", p, INTERP_RMS);

  for (u = 0; u < 64; u++) {
    msl_timing_model_t *model = msl_timing_create(p);
    msl_timing_float_t *twin = msl_timing_float_create(p);
    static msl_timing_in_t in;
    static msl_timing_fin_t fin;
    static msl_timing_out_t out;
    static msl_timing_fout_t fout;
    memset(&in, 0, sizeof(in));
    memset(&fin, 0, sizeof(fin));
    for (c = 0; c < blocks + 12; c++) {
      in.rst_n = fin.rst_n = c >= 2;
      in.reg_tim_load = fin.reg_tim_load = c == 3;
      in.reg_tim_phase = fin.reg_tim_phase = u << 10;
      for (n = 0; n < s; n++)
        for (lane = 0; lane < 4; lane++) {
          double value = scale * interp_signal(symbols[lane], 400.0 + c * s + n);
          int code = (int)floor(value + 0.5);
          int *dest = lane < 2 ? in.ing_x : in.ing_y;
          double *fdest = lane < 2 ? fin.ing_x : fin.ing_y;
          dest[2 * n + (lane & 1)] = code;
          fdest[2 * n + (lane & 1)] = value;
        }
      msl_timing_step(model, &in, &out);
      msl_timing_float_step(twin, &fin, &fout);

      /* Output of cycle c is the block that entered L_TIM cycles earlier */
      if (c >= first + 9 && c - 9 < blocks)
        for (n = 0; n < s; n++)
          for (lane = 0; lane < 4; lane++) {
            int at = (c - 9) * s + n;
            const int *src = lane < 2 ? out.tim_x : out.tim_y;
            const double *fsrc = lane < 2 ? fout.tim_x : fout.tim_y;
            fixed_out[u][lane][at] = src[2 * n + (lane & 1)];
            twin_out[u][lane][at] = fsrc[2 * n + (lane & 1)];
            ideal[lane][u][at] = scale * interp_signal(symbols[lane], 400.0 + at - u / 64.0);
          }
    }
    msl_timing_destroy(model);
    msl_timing_float_destroy(twin);
  }

  /* Error against the ideal delay, and the change of that error between neighbouring phases */
  for (u = 0; u < 64; u++) {
    double e_fixed = 0.0, e_twin = 0.0, e_step = 0.0, e_gap = 0.0, power = 0.0;
    int next = u + 1;
    for (lane = 0; lane < 4; lane++)
      for (n = (first + 1) * s; n < (blocks - 1) * s; n++) {
        double ref = ideal[lane][u][n], ef = fixed_out[u][lane][n] - ref, et = twin_out[u][lane][n] - ref;
        power += ref * ref;
        e_fixed += ef * ef;
        e_twin += et * et;
        e_gap += (ef - et) * (ef - et);
        if (next < 64) {
          double en = twin_out[next][lane][n] - ideal[lane][next][n];
          e_step += (en - et) * (en - et);
        }
      }
    e_fixed = 10 * log10(e_fixed / power + 1e-30);
    e_twin = 10 * log10(e_twin / power + 1e-30);
    e_step = next < 64 ? 10 * log10(e_step / power + 1e-30) : -200.0;
    e_gap = 10 * log10(e_gap / power + 1e-30);
    if (u == 0) zero_twin = e_twin;
    if (e_gap > worst_gap) worst_gap = e_gap;
    if (u % 8 == 0) printf("  u = %2d: error %.1f dB fixed point, %.1f dB floating point, %.1f dB change to u + 1\n", u, e_fixed, e_twin, e_step);
    if (e_fixed > worst_fixed) worst_fixed = e_fixed;
    if (e_twin > worst_twin) worst_twin = e_twin;
    if (e_step > worst_step) worst_step = e_step;
  }
  printf("INTERP | worst error %.1f dB fixed point, %.1f dB floating point, %.1f dB between neighbouring phases, "
         "%.1f dB fixed point against floating point |\n",
         worst_fixed, worst_twin, worst_step, worst_gap);
  acq_check(zero_twin < -200.0, "interp: the twin passes the input unchanged at u = 0");

  /* Input and output rounding to one LSB at 100 LSB rms give -47.8 dB */
  acq_check(worst_gap < -45.0, "interp: fixed point within -45 dB of the twin at every phase");
}

/* Run one named scenario of a build, returns the number of failed checks */
int msl_acquire_test(int p, const char *scenario) {
  static const double offsets[3] = {-2.5e9, 0.0, 2.5e9};
  acq_case_t tc;
  acq_result_t r;
  int before = fails, k;

  apb_errors = 0;
  if (!strcmp(scenario, "sweep")) {
    for (k = 0; k < 3; k++) {
      tc = impaired_case(p, offsets[k]);
      acq_run(&tc, &r);
      print_row(&tc, &r);
    }
  } else if (!strcmp(scenario, "interp")) {
    run_interp();
  } else if (!strcmp(scenario, "spread")) {
    run_spread(p, offsets, 3);
  } else if (!strcmp(scenario, "cold")) {

    /* Give up at twice the target to keep a failing run inside the regression budget */
    acquire_limit = 2 * ACQ_TARGET_SYMBOLS;
    tc = impaired_case(p, 2.5e9);
    acq_run(&tc, &r);
    print_row(&tc, &r);
  } else if (!strcmp(scenario, "relock")) {
    tc = impaired_case(p, -2.5e9);
    tc.name = "signal";
    tc.relock = RELOCK_SIGNAL;
    acq_run(&tc, &r);
    print_row(&tc, &r);
    run_range(p);
  } else if (!strcmp(scenario, "range")) {
    acquire_limit = 2 * ACQ_TARGET_SYMBOLS;
    run_range(p);
  } else if (!strcmp(scenario, "exchanged")) {
    acquire_limit = 2 * ACQ_TARGET_SYMBOLS;
    run_exchanged(p);
  } else if (!strcmp(scenario, "loops")) {
    tc = impaired_case(p, 1.0e9);
    tc.name = "clock";
    tc.clock_ppm = -20.0;
    tc.timing_phase = 0.4;
    tc.relock = RELOCK_NONE;
    tc.twin = 1;
    acq_run(&tc, &r);
    print_row(&tc, &r);
    tc = impaired_case(p, 0.0);
    tc.name = "drift";
    tc.relock = RELOCK_NONE;
    tc.drift_hz_per_block = 200.0;
    acq_run(&tc, &r);
    print_row(&tc, &r);
    tc = impaired_case(p, 0.0);
    tc.name = "slips";
    tc.relock = RELOCK_NONE;
    tc.slips = 1;
    acq_run(&tc, &r);
    print_row(&tc, &r);
    run_exchanged(p);
  } else {
    printf("unknown scenario %s\n", scenario);
    fails++;
  }
  return fails - before;
}

#ifdef __cplusplus
}
#endif

#ifdef MSL_ACQUIRE_MAIN
int main(int argc, char **argv) {
  int p = argc > 1 ? atoi(argv[1]) : 32;
  const char *scenario = argc > 2 ? argv[2] : "cold";
  int k;
  setvbuf(stdout, NULL, _IOLBF, 0);
  if (!strcmp(scenario, "case")) {
    acq_case_t tc = impaired_case(p, 0.0);
    acq_result_t r;
    for (k = 3; k < argc; k++)
      if (acq_override(&tc, argv[k]) != 0) {
        fprintf(stderr, "unknown setting %s\n", argv[k]);
        return 2;
      }
    acq_run(&tc, &r);
    print_row(&tc, &r);
  } else {
    for (k = 3; k < argc; k++) {
      acq_case_t unused = impaired_case(p, 0.0);
      if (acq_override(&unused, argv[k]) != 0) {
        fprintf(stderr, "unknown setting %s\n", argv[k]);
        return 2;
      }
    }
    msl_acquire_test(p, scenario);
  }
  printf("%s\n", fails ? "TEST FAILED" : "TEST PASSED");
  return fails ? 1 : 0;
}
#endif
