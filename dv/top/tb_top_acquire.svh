// Acquire flow

localparam longint ACQ_TARGET_SYMBOLS = 2000000;
localparam real ACQ_LINEWIDTH_HZ = 200.0e3;
localparam real ACQ_ESN0_DB = 9.8;
localparam real ACQ_WAVELENGTH_NM = 1550.0;
localparam real ACQ_LIGHT_M_PER_S = 299792458.0;
localparam real ACQ_SYNTH_PPM_PER_LSB = 1.0e6 / 17179869184.0;
localparam int ACQ_BER_SUPERFRAMES = 4;
localparam int ACQ_RELOCK_BER_SUPERFRAMES = 2;
localparam int ACQ_SETTLE_SUPERFRAMES = 2;
localparam int ACQ_LOSS_SUPERFRAMES = 12;
localparam int ACQ_NCO_EDGE_BLOCKS = 16;

// Testbench limits, not figures of the specification. Half a ppm is 2.5% of the clock offset,
// and a quarter sample is an eighth of the two samples that 20 ppm moves the NCO over the six
// watched superframes when the integral path has not taken it up.
localparam real ACQ_RESIDUAL_PPM_LIMIT = 0.5;
localparam real ACQ_NCO_DRIFT_LIMIT = 0.25;

// Saturation burst in the frequency pull-in (+sat_burst ADC blocks, none by default). The burst
// is placed on the end of the fourth pull-in window, so that it taints two windows, and it is
// buried in noise so that its pilots give a strong estimate of random angle.
localparam int ACQ_SAT_AFTER_RESULTS = 2;
localparam int ACQ_SAT_WINDOWS_AHEAD = 2;
localparam int ACQ_SAT_REACH = L_ING + L_TIM + L_CDC + L_EQ + 16;
localparam real ACQ_SAT_GAIN = 4.0;
localparam real ACQ_SAT_ESN0_DB = -10.0;
localparam int ACQ_PULL_UPDATES = 8;
localparam int ACQ_SAT_SETTLE = 6;
localparam real ACQ_RESIDUAL_UNITS = 256.0;

// Lane delays of the channel in samples, cancelled by the skew registers
real    acq_skew                   [4] = '{0.0, 0.25, -0.375, 0.125};

// Format of the cold start and the acquisition settings of the frequency unit, which a dense
// format may need larger (+kc, +frq_dwell)
int     acq_format = 0;
int     acq_kc = 6;
int     acq_frq_dwell = 1000;
real    acq_adc_gain = 64.0;
real    acq_esn0_db = ACQ_ESN0_DB;

// Cycle watch of the reset, the stream and the timing loop
bit     acq_watch = 1'b0;
bit     acq_rst_seen = 1'b0;
longint acq_release = -1;
bit     acq_stream_on = 1'b0;
longint acq_stream_starts = 0;
longint acq_stream_start = -1;
int     acq_delay_min = 1 << 20;
int     acq_delay_max = -(1 << 20);
longint acq_range_errors = 0;
real    acq_ted_sum = 0.0;
real    acq_ted_square = 0.0;
longint acq_ted_count = 0;
bit     acq_nco_on = 1'b0;
real    acq_nco_trace              [$];

// Tainted TRACK results as the model takes them, and the move of the RTL word that each allows
int     acq_sat_blocks = 0;
longint acq_sat_first = -1;
int     acq_sat_pull = 0;
int     acq_sat_hold = 0;
int     acq_sat_over = 0;
int     acq_sat_largest = 0;
longint acq_sat_check_at = -1;
int     acq_sat_word = 0;
int     acq_sat_bound = 0;
real    acq_word_error_sum = 0.0;
longint acq_word_error_count = 0;

always @(posedge clk) begin
  int  delay;
  real position;

  // Note the release of the core reset and every start of the LLR stream
  if (!rst_n) acq_rst_seen = 1'b1;
  else if (acq_rst_seen && acq_release < 0) acq_release = cycle;
  if (acq_release >= 0 && m_axis_tvalid && m_axis_tready && !acq_stream_on) begin
    acq_stream_starts++;
    acq_stream_start = cycle;
  end
  if (acq_release >= 0) acq_stream_on = m_axis_tvalid;

  // Watch the NCO and the detector every cycle
  if (acq_watch && rst_n) begin
    delay = int'($signed(u_dut.tim_status[25:16]));
    if (delay < acq_delay_min) acq_delay_min = delay;
    if (delay > acq_delay_max) acq_delay_max = delay;
    if (u_dut.tim_range_err) begin
      acq_range_errors++;
      if (acq_range_errors <= REPORT_LIMIT) $display("[%0d] timing range error", cycle);
    end
    if (u_dut.cdc_ted_valid) begin
      acq_ted_sum += real'($signed(u_dut.cdc_ted));
      acq_ted_square += real'($signed(u_dut.cdc_ted)) ** 2;
      acq_ted_count++;
    end
    if (acq_nco_on) begin
      position = real'(delay) + real'(u_dut.tim_status[15:0]) / 65536.0;
      acq_nco_trace.push_back(position);
      acq_word_error_sum += real'($signed(u_dut.frq_est)) -
          msl_channel_get_param(channel, "cfo_hz") * 16777216.0 / (real'(P) * 480.0e6);
      acq_word_error_count++;
    end
  end
end

// Follow every TRACK step that the model takes from a tainted window. Its reading is clipped to
// the bound B of the format, so the word may move by at most (B >> shift) + abs(D >> 8), with
// the pull-in or hold shift. The step is added to the loop in the next cycle and the word
// follows one cycle later, so the RTL word is compared a few cycles on, well before the next
// window ends.
always @(posedge clk) begin
  int loop_state[16];
  int move, shift, drift_move;
  if (acq_watch && rst_n && model != null && acq_sat_blocks > 0) begin
    if (acq_sat_check_at >= 0 && cycle >= acq_sat_check_at) begin
      move = int'($signed(u_dut.frq_est)) - acq_sat_word;
      if (move < 0) move = -move;
      if (move > acq_sat_largest) acq_sat_largest = move;
      $display("[%0d] tainted window moved the word %0d units, bound %0d", cycle, move,
               acq_sat_bound);
      if (move > acq_sat_bound) acq_sat_over++;
      acq_sat_check_at = -1;
    end
    void'(msl_rx_model_freq_loop(model, loop_state));
    if (loop_state[0] == FRQ_MODE_TRACK && loop_state[3] != 0 && loop_state[4] != 0) begin
      if (loop_state[6] != 0) acq_sat_pull++;
      else acq_sat_hold++;
      shift = loop_state[6] != 0 ? loop_state[7] : loop_state[8];
      drift_move = (loop_state[2] >>> 8) < 0 ? -(loop_state[2] >>> 8) : loop_state[2] >>> 8;
      acq_sat_word = int'($signed(u_dut.frq_est));
      acq_sat_bound = ((1 << (15 - loop_state[9])) >> shift);
      if (acq_sat_bound < 1) acq_sat_bound = 1;
      acq_sat_bound += drift_move;
      acq_sat_check_at = cycle + ACQ_SAT_SETTLE;
      $display("[%0d] tainted TRACK result in the %s, %0d results taken, drift word %0d", cycle,
               loop_state[6] != 0 ? "pull-in" : "hold", loop_state[1], loop_state[2]);
    end
  end
end

// Place the burst once the model has taken the given number of pull-in results
task automatic acq_sat_burst();
  int loop_state[16];
  int window;
  longint offset;
  do begin
    @(posedge clk);
    void'(msl_rx_model_freq_loop(model, loop_state));
  end while (!(loop_state[0] == FRQ_MODE_TRACK && loop_state[1] == ACQ_SAT_AFTER_RESULTS));

  // The window that gave this result ended 16 cycles ago. Centre the flagged blocks, which run
  // from one block before the burst to six after it, on the end of a later window.
  window = 1 << (acq_kc < 10 ? acq_kc : 10);
  offset = ACQ_SAT_WINDOWS_AHEAD * window - 16 - ACQ_SAT_REACH - (acq_sat_blocks + 3) / 2;
  acq_sat_first = longint'(msl_channel_get_param(channel, "adc_block")) + offset;
  channel_set(channel, "burst_block", real'(acq_sat_first));
  channel_set(channel, "burst_blocks", real'(acq_sat_blocks));
  channel_set(channel, "burst_gain", ACQ_SAT_GAIN);
  $display("[%0d] ADC gain raised %.1f times and Es/N0 dropped to %.1f dB on blocks %0d to %0d",
           cycle, ACQ_SAT_GAIN, ACQ_SAT_ESN0_DB, acq_sat_first,
           acq_sat_first + acq_sat_blocks - 1);
  while (longint'(msl_channel_get_param(channel, "adc_block")) < acq_sat_first) @(posedge clk);
  channel_set(channel, "esn0_db", ACQ_SAT_ESN0_DB);
  while (longint'(msl_channel_get_param(channel, "adc_block")) < acq_sat_first + acq_sat_blocks)
    @(posedge clk);
  channel_set(channel, "esn0_db", acq_esn0_db);
endtask

// Dispersion whose impulse response fills the whole span of the build
function automatic real acq_span_dispersion();
  real fs, theta_per_ps_nm;
  fs = 2.0 * P * 480.0e6;
  theta_per_ps_nm = 3.14159265358979 * (ACQ_WAVELENGTH_NM * 1.0e-9) ** 2 * 1.0e-3 * fs ** 2 /
      ACQ_LIGHT_M_PER_S;
  return CD_SPAN * 3.14159265358979 / theta_per_ps_nm;
endfunction

// Skew code that cancels a channel lane delay, with the five samples of common skew
function automatic int acq_skew_code(input real skew);
  return int'($floor((ING_SKEW - skew) * 64.0 + 0.5)) & 'h3ff;
endfunction

// Full impaired channel of the acceptance test
task automatic acq_channel(input real cfo_hz, input real clock_ppm, input real tau,
                           input real esn0_db);
  string lane_name[4] = '{"skew_xi", "skew_xq", "skew_yi", "skew_yq"};
  channel_set(channel, "cd_ps_nm", acq_span_dispersion());
  channel_set(channel, "pol_theta", 0.6);
  channel_set(channel, "pol_phase", 1.1);
  for (int k = 0; k < 4; k++) channel_set(channel, lane_name[k], acq_skew[k] + tau);
  channel_set(channel, "cfo_hz", cfo_hz);
  channel_set(channel, "clock_ppm", clock_ppm);
  channel_set(channel, "synth_ppm_per_lsb", ACQ_SYNTH_PPM_PER_LSB);
  channel_set(channel, "linewidth_hz", ACQ_LINEWIDTH_HZ);
  channel_set(channel, "awgn_on", 1.0);
  channel_set(channel, "esn0_db", esn0_db);
  channel_set(channel, "format", real'(acq_format));
  channel_set(channel, "adc_gain", acq_adc_gain);
  $display(
      "[%0d] channel: offset %.2f GHz, clock %.1f ppm, timing phase %.2f sample, dispersion %.1f ps/nm over %0d samples, Es/N0 %.1f dB, %.0f kHz",
      cycle, cfo_hz / 1.0e9, clock_ppm, tau, acq_span_dispersion(), CD_SPAN, esn0_db,
      ACQ_LINEWIDTH_HZ / 1.0e3);
endtask

// Dispersion bank, skews and the acquisition gains, then apply and start
task automatic acq_program();
  int coef[NFFT];
  int value;
  int timing_dwell;

  // Identify the block
  apb_read(tb_reg("ID"), value);
  if (value != tb_reg("ID_VALUE")) begin
    apb_errors++;
    $display("[%0d] ID reads %h", cycle, value);
  end

  // Bank 0 compensates the channel dispersion, centred in the block
  $display("[%0d] writing dispersion bank 0", cycle);
  msl_channel_cd_bank_dpi(P, acq_span_dispersion(), ACQ_WAVELENGTH_NM, real'(S) / 2.0, coef);
  apb_write(tb_reg("CD_ADDR"), 0);
  for (int k = 0; k < NFFT; k++) apb_write(tb_reg("CD_DATA"), coef[k]);

  // Labels, format, window and gains
  $display("[%0d] writing settings", cycle);
  for (int k = 0; k < 20; k++)
    apb_write(tb_reg("CFG_LABEL0") + 4 * k, msl_channel_label_word(channel, k));
  apb_write(tb_reg("CFG_MODE"), acq_format | (2 << 4));
  apb_write(tb_reg("CFG_ING"), 8 | (8 << 8));
  for (int k = 0; k < 4; k++) apb_write(tb_reg("CFG_SKEW0") + 4 * k, acq_skew_code(acq_skew[k]));
  tb_ber_delay(ber, ING_SKEW + 1);

  // Start the large build at kp = 1, because kp = 2 slips for about 8,000 cycles at 20 ppm
  // before the integral path has the clock. acq_track_settings returns it to kp = 2 after lock.
  apb_write(tb_reg("CFG_TIM"), (P == 128 ? 1 : 2) | (0 << 8));
  apb_write(tb_reg("CFG_EQ"), 7 | (9 << 8) | (8 << 16));
  apb_write(tb_reg("CFG_FRQ"), acq_kc | (1 << 8) | (3 << 16));
  apb_write(tb_reg("CFG_DMP_SCALE"), 16 | (16 << 8) | (16 << 16) | (16 << 24));
  apb_write(tb_reg("FRM_LOSS"), 4);

  // Keep CMA off until the integral path has pulled in the clock offset
  timing_dwell = P == 32 ? 1000 : 3000;
  apb_write(tb_reg("SEQ_STEP1") + 0, 4 | (2000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 4, timing_dwell | ((2 * timing_dwell) << 16));
  apb_write(tb_reg("SEQ_STEP1") + 8, 4000 | (8000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 12, 1000 | (4000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 16, acq_frq_dwell | ((4 * acq_frq_dwell) << 16));
  apb_write(tb_reg("SEQ_STEP1") + 20, 0 | ((5 * BLOCKS_PER_SF + 400) << 16));
  apb_write(tb_reg("SEQ_STEP1") + 24, 0 | (200 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 28, 0 | ((4 * BLOCKS_PER_SF + 400) << 16));

  // Apply, then compare unit boundaries from the start
  apb_write(tb_reg("CMD"), tb_reg("CMD_APPLY_NOW"));
  repeat (4) @(posedge clk);
  probe_on = 1'b1;
  history_unknown = 1'b0;
  apb_write(tb_reg("CMD"), tb_reg("CMD_START"));
  $display("[%0d] sequencer started", cycle);
endtask

// Shorten the timing step of a relock, since the integral path keeps the clock through a loss
// of lock, and commit kp = 2 in the large build to halve the NCO jitter
task automatic acq_track_settings();
  int sf;
  apb_write(tb_reg("SEQ_STEP1") + 4, 512 | (1024 << 16));
  if (P == 128) begin
    apb_write(tb_reg("CFG_TIM"), 2 | (0 << 8));
    apb_read(tb_reg("SF_COUNT"), sf);
    apb_write(tb_reg("COMMIT_SF"), sf + 2);
    $display("[%0d] timing gain kp = 2 committed at superframe %0d", cycle, sf + 2);
  end
endtask

// Wait for a new start of the LLR stream, printing the sequencer steps. Returns the symbols
// from the given cycle to its first beat, or -1 past the limit.
task automatic acq_wait_stream(input longint from, input longint limit_symbols,
                               output longint symbols);
  longint starts = acq_stream_starts;
  int status, last_step = -1, value;
  while (acq_stream_starts == starts) begin
    if ((cycle - from) * P > limit_symbols) begin
      symbols = -1;
      return;
    end
    repeat (64) @(posedge clk);
    apb_read(tb_reg("SEQ_STATUS"), status);
    if ((status & 'hf) != last_step) begin
      apb_read(tb_reg("MON_TIMEOUT"), value);
      $display("[%0d] sequencer step %0d after %0d symbols, NCO delay %0d to %0d, %0d timeouts",
               cycle, status & 'hf, (cycle - from) * P, acq_delay_min, acq_delay_max, value);
    end
    last_step = status & 'hf;
  end
  symbols = (acq_stream_start - from) * P;
endtask

// Score whole superframes of beats and return the bits and errors among them
task automatic acq_ber(input int count, output longint bits, output longint errors,
                       output longint unmatched);
  longint bits_before, errors_before, unmatched_before;
  repeat (ACQ_SETTLE_SUPERFRAMES * BLOCKS_PER_SF) @(posedge clk);
  bits_before = tb_ber_value(ber, "bits");
  errors_before = tb_ber_value(ber, "errors");
  unmatched_before = tb_ber_value(ber, "unmatched");
  repeat (count * BLOCKS_PER_SF) @(posedge clk);
  bits = tb_ber_value(ber, "bits") - bits_before;
  errors = tb_ber_value(ber, "errors") - errors_before;
  unmatched = tb_ber_value(ber, "unmatched") - unmatched_before;
endtask

// Net NCO movement over a window, the means of its first and last blocks
function automatic real acq_nco_drift();
  int n = acq_nco_trace.size();
  real head = 0.0, tail = 0.0;
  if (n < 2 * ACQ_NCO_EDGE_BLOCKS) return 1.0e9;
  for (int k = 0; k < ACQ_NCO_EDGE_BLOCKS; k++) begin
    head += acq_nco_trace[k];
    tail += acq_nco_trace[n-1-k];
  end
  return (tail - head) / ACQ_NCO_EDGE_BLOCKS;
endfunction

// Cold start on the impaired channel, then a forced loss of frame and the relock
task automatic run_acquire();
  real cfo_ghz, clock_ppm, tau, esn0_db;
  string format_name;
  int relock, limit_value, losses, relocks, probe_total;
  longint limit_symbols, acquire_symbols, relock_symbols, loss_cycle;
  longint bits, errors, unmatched, relock_bits, relock_errors, relock_unmatched;
  real ber_lock, ber_relock, residual_ppm, nco_drift, ted_mean, ted_rms, word_error;
  string failures[$];
  string relock_text, relock_ber_text;

  // Read the case
  if (!$value$plusargs("cfo_ghz=%f", cfo_ghz)) cfo_ghz = 2.5;
  if (!$value$plusargs("ppm=%f", clock_ppm)) clock_ppm = 20.0;
  if (!$value$plusargs("tau=%f", tau)) tau = 0.0;
  if (!$value$plusargs("format=%s", format_name)) format_name = "qpsk";
  acq_format = format_code(format_name);
  if (acq_format < 0) finish(1'b0, {"unknown format ", format_name});
  if (!FMT_SUPPORT[acq_format]) finish(1'b0, {format_name, " is not supported by this build"});
  void'($value$plusargs("kc=%d", acq_kc));
  void'($value$plusargs("sat_burst=%d", acq_sat_blocks));
  void'($value$plusargs("adc_gain=%f", acq_adc_gain));
  // Default the frequency step dwell to the one that covers the three coarse stages
  acq_frq_dwell = 3 * (1 << (acq_kc < 10 ? acq_kc : 10)) + 200;
  if (acq_frq_dwell < 1000) acq_frq_dwell = 1000;
  void'($value$plusargs("frq_dwell=%d", acq_frq_dwell));
  if (acq_kc < 0 || acq_kc > 31 || acq_frq_dwell < 1 || acq_frq_dwell > 16383)
    finish(1'b0, "+kc or +frq_dwell out of its field");

  // A dense format runs where its theory BER is 1e-3, as QPSK does at the default 9.8 dB
  if (!$value$plusargs("esn0=%f", esn0_db))
    esn0_db = acq_format == 0 ? ACQ_ESN0_DB : real'($rtoi(theory_esn0(acq_format, 1.0e-3) * 10.0 + 0.5)) / 10.0;
  acq_esn0_db = esn0_db;
  $display("[%0d] cold start in %s, KC %0d, frequency step dwell %0d cycles", cycle, format_name,
           acq_kc, acq_frq_dwell);
  if (!$value$plusargs("relock=%d", relock)) relock = 1;
  if (!$value$plusargs("acq_limit=%d", limit_value)) limit_value = 2 * ACQ_TARGET_SYMBOLS;
  limit_symbols = limit_value;
  acq_channel(cfo_ghz * 1.0e9, clock_ppm, tau, esn0_db);

  // Cold start
  channel_on = 1'b1;
  acq_watch  = 1'b1;
  reset_all();
  acq_program();
  if (acq_sat_blocks > 0)
    fork
      acq_sat_burst();
    join_none
  acq_wait_stream(acq_release, limit_symbols, acquire_symbols);
  if (acquire_symbols < 0)
    finish(1'b0, $sformatf(
           "no valid LLR within %0d symbols of the reset release (target %0d)",
           limit_symbols,
           ACQ_TARGET_SYMBOLS
           ));
  $display("[%0d] first valid LLR beat %0d symbols after the reset release (cycle %0d)", cycle,
           acquire_symbols, acq_release);
  if (acquire_symbols > ACQ_TARGET_SYMBOLS)
    failures.push_back(
        $sformatf("cold start took %0d symbols, target %0d", acquire_symbols, ACQ_TARGET_SYMBOLS));
  acq_track_settings();

  // Locked traffic, with the NCO position and the detector watched from two superframes on
  repeat (ACQ_SETTLE_SUPERFRAMES * BLOCKS_PER_SF) @(posedge clk);
  acq_ted_sum = 0.0;
  acq_ted_square = 0.0;
  acq_ted_count = 0;
  acq_nco_trace.delete();
  acq_nco_on = 1'b1;
  acq_ber(ACQ_BER_SUPERFRAMES, bits, errors, unmatched);
  acq_nco_on = 1'b0;
  ber_lock = bits > 0 ? real'(errors) / real'(bits) : 1.0;
  residual_ppm = clock_ppm + ACQ_SYNTH_PPM_PER_LSB * real'($signed(synth_freq_corr));
  nco_drift = acq_nco_drift();
  ted_mean = acq_ted_count > 0 ? acq_ted_sum / acq_ted_count : 0.0;
  ted_rms = acq_ted_count > 0 ? $sqrt(acq_ted_square / acq_ted_count) : 0.0;
  $display("[%0d] after lock: %0d bit errors in %0d bits (BER %.3e, AWGN theory %.3e), %0d blocks unmatched",
           cycle, errors, bits, ber_lock, tb_ber_theory(acq_format, esn0_db), unmatched);
  $display(
      "[%0d] residual clock offset %.3f ppm, NCO moved %.4f sample over %0d blocks, mean timing error %.1f (rms %.1f, %0d blocks)",
      cycle, residual_ppm, nco_drift, acq_nco_trace.size(), ted_mean, ted_rms, acq_ted_count);
  if (bits == 0 || unmatched != 0 || errors * 100 >= bits)
    failures.push_back($sformatf(
                       "BER %.3e after lock (%0d bits, %0d unmatched blocks), limit 1e-2",
                       ber_lock,
                       bits,
                       unmatched
                       ));
  if (residual_ppm > ACQ_RESIDUAL_PPM_LIMIT || residual_ppm < -ACQ_RESIDUAL_PPM_LIMIT)
    failures.push_back($sformatf("integral path left %.3f ppm of the clock offset", residual_ppm));
  if (nco_drift > ACQ_NCO_DRIFT_LIMIT || nco_drift < -ACQ_NCO_DRIFT_LIMIT)
    failures.push_back($sformatf("NCO moved %.3f sample in the superframes after lock", nco_drift));

  // Judge the pull-in through the burst, and the word it left
  if (acq_sat_blocks > 0) begin
    word_error = acq_word_error_count > 0 ? acq_word_error_sum / acq_word_error_count : 1.0e9;
    $display("[%0d] burst on ADC blocks %0d to %0d: %0d tainted results in the pull-in, %0d in hold, largest move %0d units, %0d over the bound, mean word error after lock %.1f units",
             cycle, acq_sat_first, acq_sat_first + acq_sat_blocks - 1, acq_sat_pull,
             acq_sat_hold, acq_sat_largest, acq_sat_over, word_error);
    if (acq_sat_first < 0) failures.push_back("the pull-in never reached the burst");
    else if (acq_sat_pull < 2)
      failures.push_back($sformatf("%0d tainted results in the pull-in, two expected", acq_sat_pull));
    if (acq_sat_over != 0)
      failures.push_back($sformatf("%0d tainted results moved the word past (B >> shift) + abs(D >> 8), largest move %0d units",
                                   acq_sat_over, acq_sat_largest));
    if (word_error > ACQ_RESIDUAL_UNITS || word_error < -ACQ_RESIDUAL_UNITS)
      failures.push_back($sformatf("mean word error %.1f units after lock, bound %.0f", word_error,
                                   ACQ_RESIDUAL_UNITS));
  end

  // Forced loss of frame: sync words and pilots stop until the frame unit gives up
  relock_symbols = -1;
  relock_bits = 0;
  relock_errors = 0;
  if (relock != 0) begin
    $display("[%0d] frame removed from the channel", cycle);
    channel_set(channel, "frame_on", 0.0);
    loss_cycle = -1;
    repeat (ACQ_LOSS_SUPERFRAMES * BLOCKS_PER_SF) begin
      @(posedge clk);
      if (u_dut.frm_lost) begin
        loss_cycle = cycle;
        break;
      end
    end
    channel_set(channel, "frame_on", 1.0);
    if (loss_cycle < 0) begin
      failures.push_back(
          $sformatf("no loss of frame within %0d superframes without a frame", ACQ_LOSS_SUPERFRAMES
          ));
    end else begin
      $display("[%0d] loss of frame, frame restored", cycle);
      while (m_axis_tvalid && cycle - loss_cycle < 4 * BLOCKS_PER_SF) @(posedge clk);
      tb_ber_restart(ber);
      acq_wait_stream(loss_cycle, limit_symbols, relock_symbols);
      apb_read(tb_reg("MON_LOCK_LOSS"), losses);
      apb_read(tb_reg("MON_RELOCK"), relocks);
      $display("[%0d] relock %0d symbols after the loss of frame, %0d loss events, %0d relocks",
               cycle, relock_symbols, losses, relocks);
      if (relock_symbols < 0)
        failures.push_back($sformatf("no relock within %0d symbols", limit_symbols));
      else if (relock_symbols > ACQ_TARGET_SYMBOLS)
        failures.push_back(
            $sformatf("relock took %0d symbols, target %0d", relock_symbols, ACQ_TARGET_SYMBOLS));
      if (losses < 1 || relocks < 1)
        failures.push_back($sformatf("%0d loss events and %0d relocks counted", losses, relocks));
      if (relock_symbols >= 0) begin
        acq_ber(ACQ_RELOCK_BER_SUPERFRAMES, relock_bits, relock_errors, relock_unmatched);
        ber_relock = relock_bits > 0 ? real'(relock_errors) / real'(relock_bits) : 1.0;
        $display("[%0d] after relock: %0d bit errors in %0d bits (BER %.3e), %0d blocks unmatched",
                 cycle, relock_errors, relock_bits, ber_relock, relock_unmatched);
        if (relock_bits == 0 || relock_unmatched != 0 || relock_errors * 100 >= relock_bits)
          failures.push_back($sformatf("BER %.3e after relock, limit 1e-2", ber_relock));
      end
    end
  end

  // Whole-run checks
  $display("[%0d] NCO delay %0d to %0d over the run, %0d range errors", cycle, acq_delay_min,
           acq_delay_max, acq_range_errors);
  if (acq_delay_min < -32 || acq_delay_max > S + 31 || acq_range_errors != 0)
    failures.push_back(
        $sformatf(
        "NCO delay %0d to %0d with %0d range errors", acq_delay_min, acq_delay_max, acq_range_errors
        ));
  probe_total = 0;
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  $display(
      "[%0d] %0d beats, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches",
      cycle, beats, mismatches, apb_mismatches, probe_total);
  if (mismatches != 0)
    failures.push_back($sformatf("%0d LLR stream mismatches against the model", mismatches));
  if (apb_mismatches != 0)
    failures.push_back($sformatf("%0d APB mismatches against the model", apb_mismatches));
  if (probe_total != 0)
    failures.push_back($sformatf("%0d unit boundary mismatches against the model", probe_total));
  if (apb_errors != 0) failures.push_back($sformatf("%0d APB transfers refused", apb_errors));
  if (input_stalls != 0)
    failures.push_back($sformatf("%0d cycles without ADC samples", input_stalls));

  // Figures line
  relock_text = relock == 0 ?
      "not run" : (relock_symbols < 0 ? "miss" : $sformatf("%0d", relock_symbols));
  relock_ber_text = relock_bits > 0 ? $sformatf("%.2e", real'(relock_errors) / real'(relock_bits)) :
      "none";
  $display(
      "ROW | P = %0d | %s | %.1f dB | KC %0d | %.1f GHz | %.0f ppm | tau %.2f | %0d | %s | %.2e | %s | %.3f ppm | %0d to %0d |",
      P, format_name, esn0_db, acq_kc, cfo_ghz, clock_ppm, tau, acquire_symbols, relock_text,
      ber_lock, relock_ber_text,
      residual_ppm, acq_delay_min, acq_delay_max);

  foreach (failures[k]) $display("check failed: %s", failures[k]);
  if (failures.size() != 0) finish(1'b0, failures[0]);
  finish(1'b1, "");
endtask
