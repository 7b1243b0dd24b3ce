// Loops flow

localparam real LOOPS_ESN0_DB = 14.0;
localparam real LOOPS_LINEWIDTH_HZ = 200.0e3;
localparam real LOOPS_BER_LIMIT = 1.0e-2;
localparam longint LOOPS_SYMBOL_LIMIT = 2000000;
localparam int LOOPS_LOCK_CYCLES = 60000;
localparam int LOOPS_LOOP_LIMIT = 64;
localparam int LOOPS_SPEC_LOOP = L_FRQ + L_CPR_ERR + 9 + L_EQ;
localparam int LOOPS_SPEC_ERR_TO_USE = 9 + L_EQ;
localparam real LOOPS_SYMBOL_RATE = real'(P) * 480.0e6;
localparam int LOOPS_SETTLE_CYCLES = 16000;
localparam int LOOPS_DRIFT_CYCLES = 40960;
localparam int LOOPS_HOLD_CYCLES = 16384;
localparam int LOOPS_SETTLE_UPDATES_CYCLES = 8192;
localparam int LOOPS_JUDGE_CYCLES = 8192;
localparam real LOOPS_RESIDUAL_UNITS = 256.0;
localparam real LOOPS_UNIT_HZ = LOOPS_SYMBOL_RATE / 16777216.0;
localparam int LOOPS_BURST_BLOCKS = 4;
localparam real LOOPS_BURST_GAIN = 4.0;
localparam real LOOPS_BURST_ESN0_DB = -10.0;
localparam int LOOPS_BURST_WATCH_CYCLES = 16384;
localparam real LOOPS_BURST_MOVE_UNITS = 8704.0;
localparam int LOOPS_EDGE_BLOCKS = 512;
localparam real LOOPS_CHANNEL_CHUNK = 4096.0;
localparam int LOOPS_FREQ_INPUT_LATENCY = L_ING + L_TIM + L_CDC + L_EQ;
localparam int LOOPS_SYNTH_DELAY = 32;
localparam real LOOPS_DELAY_TOLERANCE = 0.1;

// Lane skews of the channel, cancelled through CFG_SKEWn
real    loops_skew[4] = '{0.0, 0.25, -0.375, 0.125};
real    loops_cd_ps_nm = 0.0;
real    loops_bank_cd_ps_nm = 0.0;

// Second chained model, stepped with the same inputs except pwdata while the flag is set
chandle loops_twin;
bit     loops_twin_pwdata_on = 1'b0;
int     loops_twin_pwdata = 0;

// Update loop measurement, cycles of the first difference between the RTL and the twin
bit     loops_watch = 1'b0;
longint loops_commit_out = -1;
longint loops_err_differs = -1;
longint loops_out_differs = -1;

// Events seen on unit boundaries
longint loops_range_errors = 0;
longint loops_swap_pulses = 0;
longint loops_align_late = 0;
longint loops_align_early = 0;
longint loops_ing_apply = -1;
longint loops_tim_commit = -1;
bit     loops_align_window = 1'b0;
int     loops_adjust = 0;

// Step the twin and compare it with the RTL boundaries that the update loop passes
always @(posedge clk) begin
  if (loops_twin != null) begin
    int xi[S], xq[S], yi[S], yq[S];
    int freq_corr, tvalid, tlast, rdata, ready, slverr, interrupt;
    int tdata_words[TDATA_WORDS], tuser_words[TUSER_WORDS];
    adc_unpack(adc_xi, xi);
    adc_unpack(adc_xq, xq);
    adc_unpack(adc_yi, yi);
    adc_unpack(adc_yq, yq);
    msl_rx_model_step(loops_twin, int'(rst_n), int'(apb_rst_n), xi, xq, yi, yq, int'(adc_valid),
                      int'(m_axis_tready), int'(psel), int'(penable), int'(pwrite), int'(paddr),
                      loops_twin_pwdata_on ? loops_twin_pwdata : int'(pwdata), int'(pstrb),
                      int'(pprot), freq_corr, tvalid, tdata_words, tuser_words, tlast, rdata,
                      ready, slverr, interrupt);
    if (loops_watch) begin
      if (loops_commit_out < 0 && u_dut.eq_tag[TAG_VALID] && u_dut.eq_tag[TAG_COMMIT])
        loops_commit_out = cycle;
      if (loops_err_differs < 0 && loops_twin_differs(F_CPR_ERR)) loops_err_differs = cycle;
      if (loops_out_differs < 0 &&
          (loops_twin_differs(F_EQ_X) || loops_twin_differs(F_EQ_X + 1)))
        loops_out_differs = cycle;
    end
  end
end

// Boundary events
always @(posedge clk) begin
  if (compare_on) begin
    if (u_dut.tim_range_err) loops_range_errors++;
    if (u_dut.seq_eq_swap) loops_swap_pulses++;
    if (u_dut.seq_delay_adj_en) loops_adjust += $signed(u_dut.seq_delay_adj);
    if (u_dut.seq_delay_adj_en && loops_align_window) begin
      if ($signed(u_dut.seq_delay_adj) > 0) loops_align_late++;
      else loops_align_early++;
    end
    if (u_dut.seq_ing_apply) loops_ing_apply = cycle;
    if (u_dut.tim_tag[TAG_VALID] && u_dut.tim_tag[TAG_COMMIT]) loops_tim_commit = cycle;
  end
end

// Follow the sampling-clock delay that the synthesizer port adds in the channel, in samples.
// One port LSB is 2^-34 of the sample rate, applied after the channel's synthesizer delay.
real loops_clock_delay = 0.0;
int  loops_port[LOOPS_SYNTH_DELAY];
int  loops_port_head = 0;
always @(posedge clk) begin
  if (channel_on) begin
    real ratio;
    ratio = real'(loops_port[loops_port_head]) / 17179869184.0;
    loops_port[loops_port_head] = int'($signed(synth_freq_corr));
    loops_port_head = (loops_port_head + 1) % LOOPS_SYNTH_DELAY;
    loops_clock_delay += real'(S) * (1.0 - 1.0 / (1.0 + ratio));
  end
end

// Report where the LLR stream stops and restarts
bit loops_stream_was = 1'b0;
bit loops_lost_was = 1'b0;
logic [1:0] loops_mode_was = 2'd0;
always @(posedge clk) begin
  if (compare_on && probe_on) begin
    if (m_axis_tvalid && !loops_stream_was)
      $display("[%0d] LLR stream starts, frequency mode %0d, frequency word %0d", cycle,
               u_dut.seq_frq_mode, $signed(u_dut.frq_est));
    if (!m_axis_tvalid && loops_stream_was)
      $display("[%0d] LLR stream stops, frequency mode %0d, frequency word %0d", cycle,
               u_dut.seq_frq_mode, $signed(u_dut.frq_est));
    if (u_dut.frm_lost && !loops_lost_was) $display("[%0d] loss of frame", cycle);
    if (u_dut.seq_frq_mode != loops_mode_was)
      $display("[%0d] frequency mode %0d, frequency word %0d", cycle, u_dut.seq_frq_mode,
               $signed(u_dut.frq_est));
  end
  loops_stream_was <= m_axis_tvalid;
  loops_lost_was <= u_dut.frm_lost;
  loops_mode_was <= u_dut.seq_frq_mode;
end

// Compare one RTL boundary field with the twin
function automatic bit loops_twin_differs(input int field);
  int expect_values[PROBE_MAX];
  int seen[PROBE_MAX];
  int count, seen_count;
  count = msl_rx_model_probe(loops_twin, field, expect_values);
  dut_field(field, seen, seen_count);
  if (field == F_CPR_ERR && expect_values[0] == 0) count = 1;
  if (seen_count < count) return 1'b1;
  for (int k = 0; k < count; k++) if (seen[k] != expect_values[k]) return 1'b1;
  return 1'b0;
endfunction

// Skew register code that cancels a channel lane delay, with the common five samples
function automatic int loops_skew_code(input real skew);
  return int'($floor((real'(ING_SKEW) - skew) * 64.0 + 0.5)) & 'h3ff;
endfunction

// Dispersion whose impulse response spreads over the given number of samples
function automatic real loops_dispersion(input real samples);
  return samples * 3.141592653589793 / loops_theta_per_ps_nm();
endfunction

// Phase curvature theta of one ps/nm, from the group delay the generator gives at an offset
function automatic real loops_theta_per_ps_nm();
  real nu0, delay;
  nu0 = 1.0e9 / (2.0 * real'(P) * 480.0e6);
  delay = msl_channel_cd_delay_dpi(P, 0.0, 0.0, 1.0, 1550.0, 1.0e9);
  return delay * 3.141592653589793 / nu0;
endfunction

// Group delay of the compensating bank at a carrier offset, relative to zero offset
function automatic real loops_bank_delay(input real cfo_hz);
  return msl_channel_cd_delay_dpi(P, 0.0, loops_bank_cd_ps_nm, 0.0, 1550.0, cfo_hz);
endfunction

// Impaired channel of the loop cases, with the carrier offset of the case unless +cfo_ghz names one
task automatic loops_channel(input real pol_theta, input real pol_phase, input real cfo_hz);
  string lane_name[4] = '{"skew_xi", "skew_xq", "skew_yi", "skew_yq"};
  real cfo_ghz;
  if ($value$plusargs("cfo_ghz=%f", cfo_ghz)) cfo_hz = cfo_ghz * 1.0e9;
  channel_set(channel, "start_symbol", real'(sf_offset));
  channel_set(channel, "pol_theta", pol_theta);
  channel_set(channel, "pol_phase", pol_phase);
  channel_set(channel, "cd_ps_nm", loops_cd_ps_nm);
  channel_set(channel, "synth_delay", real'(LOOPS_SYNTH_DELAY));
  for (int k = 0; k < 4; k++) channel_set(channel, lane_name[k], loops_skew[k]);
  channel_set(channel, "cfo_hz", cfo_hz);
  channel_set(channel, "linewidth_hz", LOOPS_LINEWIDTH_HZ);
  channel_set(channel, "awgn_on", 1.0);
  channel_set(channel, "esn0_db", LOOPS_ESN0_DB);
  $display("[%0d] channel: polarization %.3f rad, phase %.3f rad, dispersion %.1f ps/nm, offset %.3f GHz, skew %.3f %.3f %.3f %.3f samples, Es/N0 %.1f dB",
           cycle, pol_theta, pol_phase, loops_cd_ps_nm, cfo_hz / 1.0e9, loops_skew[0],
           loops_skew[1], loops_skew[2], loops_skew[3], LOOPS_ESN0_DB);
endtask

// Move every lane of the channel by the same number of samples
task automatic loops_channel_shift(input real samples);
  string lane_name[4] = '{"skew_xi", "skew_xq", "skew_yi", "skew_yq"};
  for (int k = 0; k < 4; k++) channel_set(channel, lane_name[k], loops_skew[k] + samples);
endtask

// Program the receiver as software does, then start the cold-start sequence
task automatic loops_program();
  int coef[NFFT];
  int timing_dwell;

  // Write the dispersion bank
  $display("[%0d] writing dispersion bank 0 for %.1f ps/nm", cycle, loops_bank_cd_ps_nm);
  msl_channel_cd_bank_dpi(P, loops_bank_cd_ps_nm, 1550.0,
                          loops_bank_cd_ps_nm == 0.0 ? 0.0 : real'(S) / 2.0, coef);
  apb_write(tb_reg("CD_ADDR"), 0);
  for (int k = 0; k < NFFT; k++) apb_write(tb_reg("CD_DATA"), coef[k]);

  // Write labels, format, gains and the skew of every lane
  for (int k = 0; k < 20; k++)
    apb_write(tb_reg("CFG_LABEL0") + 4 * k, msl_channel_label_word(channel, k));
  apb_write(tb_reg("CFG_MODE"), 0 | (2 << 4));
  apb_write(tb_reg("CFG_ING"), 8 | (8 << 8));
  for (int k = 0; k < 4; k++) apb_write(tb_reg("CFG_SKEW0") + 4 * k, loops_skew_code(loops_skew[k]));
  tb_ber_delay(ber, ING_SKEW + 1);

  // Start the large build at kp = 1 for a faster pull-in, and go back to kp = 2 after lock
  apb_write(tb_reg("CFG_TIM"), (P == 128 ? 1 : 2) | (0 << 8));
  apb_write(tb_reg("CFG_EQ"), 7 | (9 << 8) | (8 << 16));
  apb_write(tb_reg("CFG_FRQ"), 6 | (1 << 8) | (3 << 16));
  apb_write(tb_reg("CFG_DMP_SCALE"), 16 | (16 << 8) | (16 << 16) | (16 << 24));
  apb_write(tb_reg("FRM_LOSS"), 4);

  // Write dwell and timeout of every step
  timing_dwell = P == 32 ? 1000 : 3000;
  apb_write(tb_reg("SEQ_STEP1") + 0, 4 | (2000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 4, timing_dwell | ((2 * timing_dwell) << 16));
  apb_write(tb_reg("SEQ_STEP1") + 8, 4000 | (8000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 12, 1000 | (4000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 16, 1000 | (4000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 20, 0 | ((5 * BLOCKS_PER_SF + 400) << 16));
  apb_write(tb_reg("SEQ_STEP1") + 24, 0 | (200 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 28, 0 | ((4 * BLOCKS_PER_SF + 400) << 16));

  // Apply and start
  apb_write(tb_reg("CMD"), tb_reg("CMD_APPLY_NOW"));
  repeat (4) @(posedge clk);
  probe_on = 1'b1;
  history_unknown = 1'b0;
  apb_write(tb_reg("CMD"), tb_reg("CMD_START"));
  $display("[%0d] sequencer started", cycle);
endtask

// Cold start on the loop channel, returning the symbols from reset release to the first beat
task automatic loops_cold_start(output longint symbols);
  longint started;
  channel_on = 1'b1;
  reset_all();
  started = cycle;
  loops_program();
  wait_lock(LOOPS_LOCK_CYCLES);
  symbols = (cycle - started) * P;
  $display("[%0d] cold start took %0d symbols", cycle, symbols);

  // Let the gain commit of the large build finish before a case arms its own
  acq_track_settings();
  if (P == 128) loops_commit_wait();
endtask

// Wait for the LLRs to drop and come back, returning the symbols from the given cycle
task automatic loops_relock(input longint from, output longint symbols);
  longint limit = LOOPS_SYMBOL_LIMIT / P;
  while (u_dut.seq_llr_en && cycle - from < 8 * BLOCKS_PER_SF) @(posedge clk);
  if (u_dut.seq_llr_en) finish(1'b0, "LLRs still valid after the loss");
  $display("[%0d] LLRs dropped %0d cycles after the loss", cycle, cycle - from);

  // Let the blocks already in the pipeline leave first
  while (m_axis_tvalid) begin
    if (cycle - from > limit) finish(1'b0, "LLR output never stopped after the loss");
    @(posedge clk);
  end
  while (!m_axis_tvalid) begin
    if (cycle - from > limit) finish(1'b0, $sformatf("no relock within %0d symbols", LOOPS_SYMBOL_LIMIT));
    @(posedge clk);
  end
  symbols = (cycle - from) * P;
  $display("[%0d] LLRs back %0d symbols after the loss", cycle, symbols);
  tb_ber_restart(ber);
endtask

// Bit errors over whole superframes after some settling superframes
task automatic loops_ber(input int settle, input int count, output longint bits,
                         output longint errors);
  longint target, bits_start, errors_start;
  longint limit = cycle + longint'(settle + count + 4) * 2 * BLOCKS_PER_SF;
  target = beats_checked + longint'(settle) * BLOCKS_PER_SF;
  while (beats_checked < target) begin
    if (cycle > limit) finish(1'b0, "LLR stream stopped");
    @(posedge clk);
  end
  bits_start = tb_ber_value(ber, "bits");
  errors_start = tb_ber_value(ber, "errors");
  target = beats_checked + longint'(count) * BLOCKS_PER_SF;
  while (beats_checked < target) begin
    if (cycle > limit) finish(1'b0, "LLR stream stopped");
    @(posedge clk);
  end
  bits = tb_ber_value(ber, "bits") - bits_start;
  errors = tb_ber_value(ber, "errors") - errors_start;
  $display("[%0d] %0d bit errors in %0d payload bits (BER %.2e) over %0d superframes", cycle,
           errors, bits, bits > 0 ? real'(errors) / real'(bits) : 0.0, count);
endtask

// BER and model agreement of a window, appended to the reason when it fails
task automatic loops_judge_ber(input string what, input longint bits, input longint errors,
                               inout string reason);
  if (reason != "") return;
  if (bits == 0) reason = {"no payload bits ", what};
  else if (real'(errors) / real'(bits) >= LOOPS_BER_LIMIT)
    reason = $sformatf("BER %.2e %s (limit %.0e)", real'(errors) / real'(bits), what,
                       LOOPS_BER_LIMIT);
endtask

task automatic loops_judge_model(inout string reason);
  int probe_total = 0;
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  $display("[%0d] %0d beats, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches, %0d refused transfers",
           cycle, beats, mismatches, apb_mismatches, probe_total, apb_errors);
  if (reason != "") return;
  if (mismatches != 0) reason = $sformatf("%0d LLR stream mismatches against the model", mismatches);
  else if (apb_mismatches != 0) reason = $sformatf("%0d APB mismatches against the model", apb_mismatches);
  else if (probe_total != 0) reason = $sformatf("%0d unit boundary mismatches against the model", probe_total);
  else if (apb_errors != 0) reason = $sformatf("%0d APB transfers refused", apb_errors);
  else if (held_violations != 0 || gap_errors != 0) reason = "stream rule broken";
endtask

// Wait until a commit armed now has crossed the pipeline
task automatic loops_commit_wait();
  int status;
  longint start = cycle;
  do begin
    repeat (32) @(posedge clk);
    apb_read(tb_reg("COMMIT_STATUS"), status);
    if (cycle - start > 8 * BLOCKS_PER_SF + 2000) finish(1'b0, "commit did not complete");
  end while ((status & (tb_reg("COMMIT_STATUS_PENDING") | tb_reg("COMMIT_STATUS_STAGED") |
                        tb_reg("COMMIT_STATUS_TRAVEL"))) != 0);
endtask

// Arm a commit two superframes ahead
task automatic loops_arm(output int sf);
  apb_read(tb_reg("SF_COUNT"), sf);
  sf = sf + 2;
  apb_write(tb_reg("COMMIT_SF"), sf);
endtask

// Frequency word F in Hz
function automatic real loops_freq_hz(input int word);
  return real'(word) * LOOPS_SYMBOL_RATE / 16777216.0;
endfunction

// Frequency word against the carrier offset the channel applies now
function automatic real loops_freq_error();
  return loops_freq_hz(int'($signed(u_dut.frq_est))) - msl_channel_get_param(channel, "cfo_hz");
endfunction

// Carrier drift during tracking, then the equalizer update loop against the twin
task automatic loops_converge(input real pol_theta, output string reason);
  longint symbols, bits, errors, settle_start, bubbles_start;
  int sf, word_start, word_end, losses_start, losses_end;
  real cfo_start, cfo_end, tracked_hz, sent_hz, rate, lag, drift_lag, hold_error, lead;
  int loop_cycles, err_to_use, out_to_err;
  string loop_reason = "";

  loops_channel(pol_theta, 1.1, 1.0e9);
  loops_cold_start(symbols);
  loops_ber(2, 2, bits, errors);
  reason = "";
  loops_judge_ber("on both polarizations after convergence", bits, errors, reason);
  if (symbols > LOOPS_SYMBOL_LIMIT && reason == "")
    reason = $sformatf("cold start took %0d symbols", symbols);
  if (reason != "") return;

  // Let the pilot loop pull in the rest of the coarse estimate
  settle_start = cycle;
  while (loops_freq_error() > LOOPS_RESIDUAL_UNITS * LOOPS_UNIT_HZ ||
         loops_freq_error() < -LOOPS_RESIDUAL_UNITS * LOOPS_UNIT_HZ) begin
    if (cycle - settle_start > LOOPS_SETTLE_CYCLES) begin
      reason = $sformatf("frequency error still %.3f MHz %0d cycles after lock",
                         loops_freq_error() / 1.0e6, cycle - settle_start);
      break;
    end
    repeat (16) @(posedge clk);
  end
  $display("[%0d] frequency error %.3f MHz %0d cycles after lock", cycle,
           loops_freq_error() / 1.0e6, cycle - settle_start);

  // Drift the carrier while the pilots track it, then hold it
  if (!$value$plusargs("drift=%f", rate)) rate = 1.0e12;
  apb_read(tb_reg("MON_LOCK_LOSS"), losses_start);
  bubbles_start = bubbles;
  bits = tb_ber_value(ber, "bits");
  errors = tb_ber_value(ber, "errors");
  word_start = int'($signed(u_dut.frq_est));
  cfo_start = msl_channel_get_param(channel, "cfo_hz");
  channel_set(channel, "cfo_rate_hz_per_s", rate);
  $display("[%0d] carrier drift of %.2e Hz/s from %.4f GHz, frequency word %0d (%.4f GHz), %.1f units of F per update",
           cycle, rate, cfo_start / 1.0e9, word_start, loops_freq_hz(word_start) / 1.0e9,
           rate * 64.0 / 480.0e6 / LOOPS_UNIT_HZ);
  // The channel drifts its offset once per chunk of samples and applies the new value to the
  // chunk it filters next, and the receiver takes a fixed number of cycles to bring a sample to
  // the frequency unit. Judge the lag against the offset of the block the unit sees.
  lead = LOOPS_CHANNEL_CHUNK / (2.0 * LOOPS_SYMBOL_RATE) + real'(LOOPS_FREQ_INPUT_LATENCY) / 480.0e6;
  $display("[%0d] offset at the frequency unit trails the channel by %.1f ns, %.1f units during the drift",
           cycle, lead * 1.0e9, rate * lead / LOOPS_UNIT_HZ);
  lag = 0.0;
  drift_lag = 0.0;
  hold_error = 0.0;
  for (int k = 0; k < LOOPS_DRIFT_CYCLES + LOOPS_HOLD_CYCLES; k++) begin
    @(posedge clk);
    if (k == LOOPS_DRIFT_CYCLES) channel_set(channel, "cfo_rate_hz_per_s", 0.0);
    if (loops_freq_error() > lag) lag = loops_freq_error();
    if (-loops_freq_error() > lag) lag = -loops_freq_error();
    if (k >= 2 * LOOPS_SETTLE_UPDATES_CYCLES && k < LOOPS_DRIFT_CYCLES)
      drift_lag += (loops_freq_error() + rate * lead) /
          real'(LOOPS_DRIFT_CYCLES - 2 * LOOPS_SETTLE_UPDATES_CYCLES);
    if (k >= LOOPS_DRIFT_CYCLES + LOOPS_SETTLE_UPDATES_CYCLES)
      hold_error += loops_freq_error() / real'(LOOPS_HOLD_CYCLES - LOOPS_SETTLE_UPDATES_CYCLES);
    if (k % 2048 == 0)
      $display("[%0d] drift cycle %0d, frequency error %.1f units", cycle, k,
               loops_freq_error() / LOOPS_UNIT_HZ);
  end
  cfo_end = msl_channel_get_param(channel, "cfo_hz");
  word_end = int'($signed(u_dut.frq_est));
  apb_read(tb_reg("MON_LOCK_LOSS"), losses_end);
  bits = tb_ber_value(ber, "bits") - bits;
  errors = tb_ber_value(ber, "errors") - errors;
  sent_hz = cfo_end - cfo_start;
  tracked_hz = loops_freq_hz(word_end) - loops_freq_hz(word_start);
  $display("[%0d] drift of %0d cycles and hold of %0d: channel moved %.3f MHz, frequency word %.3f MHz, largest error %.3f MHz (%.0f units)",
           cycle, LOOPS_DRIFT_CYCLES, LOOPS_HOLD_CYCLES, sent_hz / 1.0e6, tracked_hz / 1.0e6,
           lag / 1.0e6, lag / LOOPS_UNIT_HZ);
  $display("[%0d] mean error over the last %0d cycles of the drift %.1f units against the offset at the unit, over the last %0d of the hold %.1f units (bound %.0f)",
           cycle, LOOPS_DRIFT_CYCLES - 2 * LOOPS_SETTLE_UPDATES_CYCLES, drift_lag / LOOPS_UNIT_HZ,
           LOOPS_HOLD_CYCLES - LOOPS_SETTLE_UPDATES_CYCLES, hold_error / LOOPS_UNIT_HZ,
           LOOPS_RESIDUAL_UNITS);
  $display("[%0d] %0d bit errors in %0d payload bits during the drift", cycle, errors, bits);
  if (reason == "" && (losses_end != losses_start || bubbles != bubbles_start))
    reason = $sformatf("%0d losses of lock and %0d LLR gaps during the drift",
                       losses_end - losses_start, bubbles - bubbles_start);
  loops_judge_ber("during the drift", bits, errors, reason);
  if (reason == "" && (drift_lag > LOOPS_RESIDUAL_UNITS * LOOPS_UNIT_HZ ||
                       -drift_lag > LOOPS_RESIDUAL_UNITS * LOOPS_UNIT_HZ))
    reason = $sformatf("lag %.1f units at the end of the drift, bound %.0f",
                       drift_lag / LOOPS_UNIT_HZ, LOOPS_RESIDUAL_UNITS);
  if (reason == "" && (hold_error > LOOPS_RESIDUAL_UNITS * LOOPS_UNIT_HZ ||
                       -hold_error > LOOPS_RESIDUAL_UNITS * LOOPS_UNIT_HZ))
    reason = $sformatf("frequency error %.1f units after the drift, bound %.0f",
                       hold_error / LOOPS_UNIT_HZ, LOOPS_RESIDUAL_UNITS);

  // Measure the update loop last. The DD step code 1 that makes one changed error show in the
  // output also costs the frame within a few superframes.
  apb_write(tb_reg("CFG_EQ"), 7 | (9 << 8) | (1 << 16));
  loops_arm(sf);
  loops_commit_wait();
  $display("[%0d] DD step code 1 committed at superframe %0d", cycle, sf);

  // Commit A = 96 in the RTL and A = 32 in the twin, then watch both
  @(negedge clk);
  loops_twin_pwdata = 0 | (0 << 4);
  loops_twin_pwdata_on = 1'b1;
  apb_write(tb_reg("CFG_MODE"), 0 | (2 << 4));
  loops_twin_pwdata_on = 1'b0;
  loops_watch = 1'b1;
  loops_arm(sf);
  $display("[%0d] window commit armed for superframe %0d, A = 96 in the RTL and 32 in the twin",
           cycle, sf);
  while (loops_out_differs < 0 && cycle < max_cycles) begin
    @(posedge clk);
    if (loops_commit_out >= 0 && cycle - loops_commit_out > 4 * LOOPS_LOOP_LIMIT) break;
  end
  loops_watch = 1'b0;
  loops_twin = null;
  if (loops_commit_out < 0 || loops_err_differs < 0 || loops_out_differs < 0) begin
    loop_reason = $sformatf("update loop not measured (commit block out %0d, error differs %0d, output differs %0d)",
                            loops_commit_out, loops_err_differs, loops_out_differs);
  end else begin
    loop_cycles = int'(loops_out_differs - loops_commit_out);
    out_to_err = int'(loops_err_differs - loops_commit_out);
    err_to_use = int'(loops_out_differs - loops_err_differs);
    $display("[%0d] update loop: commit block leaves the equalizer in cycle %0d, its error reaches the update in cycle %0d, the first output on new taps leaves in cycle %0d",
             cycle, loops_commit_out, loops_err_differs, loops_out_differs);
    $display("[%0d] update loop %0d cycles (output to error %0d, error to output on new taps %0d), specified %0d, limit %0d",
             cycle, loop_cycles, out_to_err, err_to_use, LOOPS_SPEC_LOOP, LOOPS_LOOP_LIMIT);
    if (loop_cycles > LOOPS_LOOP_LIMIT)
      loop_reason = $sformatf("update loop %0d cycles, limit %0d", loop_cycles, LOOPS_LOOP_LIMIT);
    else if (loop_cycles != LOOPS_SPEC_LOOP || err_to_use != LOOPS_SPEC_ERR_TO_USE)
      loop_reason = $sformatf("update loop %0d cycles with %0d from error to output, specified %0d and %0d",
                              loop_cycles, err_to_use, LOOPS_SPEC_LOOP, LOOPS_SPEC_ERR_TO_USE);
  end

  if (reason == "") reason = loop_reason;
  loops_judge_model(reason);
endtask

// Saturation burst during the QPSK hold phase, against the clip of the frequency loop
task automatic loops_hold_qpsk(input real pol_theta, output string reason);
  longint symbols, bits, errors, settle_start, bubbles_start;
  int losses_start, losses_end, word, largest;
  real word_ref, error_after;
  longint first_block;

  loops_channel(pol_theta, 1.1, 1.0e9);
  loops_cold_start(symbols);
  loops_ber(2, 2, bits, errors);
  reason = "";
  loops_judge_ber("after the cold start", bits, errors, reason);
  if (reason != "") return;

  // Let the pilot loop settle into its hold phase
  settle_start = cycle;
  while (cycle - settle_start < 64 * 32) @(posedge clk);
  word_ref = 0.0;
  for (int k = 0; k < 1024; k++) begin
    @(posedge clk);
    word_ref += real'($signed(u_dut.frq_est)) / 1024.0;
  end
  $display("[%0d] hold word %.1f, frequency error %.1f units", cycle, word_ref,
           loops_freq_error() / LOOPS_UNIT_HZ);

  // Saturate a few ADC blocks and follow the word
  apb_read(tb_reg("MON_LOCK_LOSS"), losses_start);
  bubbles_start = bubbles;
  first_block = longint'(msl_channel_get_param(channel, "adc_block")) + 8;
  channel_set(channel, "burst_block", real'(first_block));
  channel_set(channel, "burst_blocks", real'(LOOPS_BURST_BLOCKS));
  channel_set(channel, "burst_gain", LOOPS_BURST_GAIN);
  $display("[%0d] ADC gain raised %.1f times and Es/N0 dropped to %.1f dB on blocks %0d to %0d",
           cycle, LOOPS_BURST_GAIN, LOOPS_BURST_ESN0_DB, first_block,
           first_block + LOOPS_BURST_BLOCKS - 1);
  largest = 0;
  error_after = 0.0;
  for (int k = 0; k < LOOPS_BURST_WATCH_CYCLES; k++) begin
    @(posedge clk);
    if (k >= LOOPS_BURST_WATCH_CYCLES - LOOPS_JUDGE_CYCLES)
      error_after += loops_freq_error() / real'(LOOPS_JUDGE_CYCLES);

    // Bury the burst blocks in noise, so their pilots give a strong estimate of random angle
    if (longint'(msl_channel_get_param(channel, "adc_block")) == first_block)
      channel_set(channel, "esn0_db", LOOPS_BURST_ESN0_DB);
    if (longint'(msl_channel_get_param(channel, "adc_block")) ==
        first_block + LOOPS_BURST_BLOCKS - 1)
      channel_set(channel, "esn0_db", LOOPS_ESN0_DB);
    word = int'(real'($signed(u_dut.frq_est)) - word_ref);
    if (word < 0) word = -word;
    if (word > largest) largest = word;
    if (k % 640 == 0)
      $display("[%0d] word moved %0d units, largest %0d", cycle, word, largest);
  end
  loops_ber(1, 2, bits, errors);
  apb_read(tb_reg("MON_LOCK_LOSS"), losses_end);
  $display("[%0d] largest move of the word %0d units (limit %.0f), mean frequency error at the end %.1f units, %0d losses of lock, %0d LLR gaps",
           cycle, largest, LOOPS_BURST_MOVE_UNITS, error_after / LOOPS_UNIT_HZ,
           losses_end - losses_start, bubbles - bubbles_start);
  if (losses_end != losses_start || bubbles != bubbles_start)
    reason = $sformatf("%0d losses of lock and %0d LLR gaps after the burst",
                       losses_end - losses_start, bubbles - bubbles_start);
  else if (real'(largest) >= LOOPS_BURST_MOVE_UNITS)
    reason = $sformatf("word moved %0d units after the burst, limit %.0f", largest,
                       LOOPS_BURST_MOVE_UNITS);
  loops_judge_ber("after the burst", bits, errors, reason);
  if (reason == "" && (error_after > LOOPS_RESIDUAL_UNITS * LOOPS_UNIT_HZ ||
                       -error_after > LOOPS_RESIDUAL_UNITS * LOOPS_UNIT_HZ))
    reason = $sformatf("frequency error %.1f units after the burst, bound %.0f",
                       error_after / LOOPS_UNIT_HZ, LOOPS_RESIDUAL_UNITS);
  loops_judge_model(reason);
endtask

// X and Y exchanged by the channel, found by the frame unit and swapped back once
task automatic loops_exchanged(output string reason);
  longint symbols, bits, errors;
  int frame;
  loops_channel(3.141592653589793 / 2.0, 1.1, 0.0);
  loops_cold_start(symbols);
  loops_ber(2, 2, bits, errors);
  apb_read(tb_reg("FRM_STATUS"), frame);
  $display("[%0d] frame status %h, %0d swap pulses", cycle, frame, loops_swap_pulses);
  reason = "";
  loops_judge_ber("after lock", bits, errors, reason);
  if (reason == "" && (frame & (1 << 16)) == 0) reason = "frame not found exchanged";
  if (reason == "" && loops_swap_pulses != 1)
    reason = $sformatf("%0d row swaps, one expected", loops_swap_pulses);
  loops_judge_model(reason);
endtask

// Relock after loss of signal, loss of frame or a timing range error
task automatic loops_relock_case(input string kind, output string reason);
  longint symbols, relock_symbols, bits, errors, from;
  int losses, relocks, status;
  loops_channel(0.6, 1.1, -2.5e9);
  loops_cold_start(symbols);
  loops_ber(1, 1, bits, errors);
  reason = "";
  loops_judge_ber("after the cold start", bits, errors, reason);
  if (reason != "") return;

  // Force the loss
  @(negedge clk);
  from = cycle;
  case (kind)
    "signal": begin
      $display("[%0d] ADC valid low for 64 cycles", cycle);
      channel_on = 1'b0;
      adc_valid = 1'b0;
      repeat (64) @(negedge clk);

      // The stall monitor sees one cycle with the channel on before the first new block
      channel_on = 1'b1;
      input_stalls = input_stalls - 1;
    end
    "frame": begin
      $display("[%0d] frame off until the frame unit reports the loss", cycle);
      channel_set(channel, "frame_on", 0.0);
      while (!u_dut.frm_lost) begin
        if (cycle - from > 16 * BLOCKS_PER_SF) finish(1'b0, "no loss of frame");
        @(posedge clk);
      end
      @(negedge clk);
      channel_set(channel, "frame_on", 1.0);
      $display("[%0d] loss of frame after %0d cycles, frame on again", cycle, cycle - from);
    end
    default: begin
      $display("[%0d] NCO loaded at the upper edge of its range", cycle);
      apb_write(tb_reg("TIM_DELAY"), S + 31);
      apb_write(tb_reg("CMD"), tb_reg("CMD_TIM_LOAD"));
    end
  endcase
  loops_relock(from, relock_symbols);
  apb_read(tb_reg("MON_LOCK_LOSS"), losses);
  apb_read(tb_reg("MON_RELOCK"), relocks);
  apb_read(tb_reg("TIM_STATUS"), status);
  $display("[%0d] relock after loss of %s: %0d symbols, %0d loss events, %0d relocks, %0d range errors",
           cycle, kind, relock_symbols, losses, relocks, loops_range_errors);
  loops_ber(2, 2, bits, errors);
  if (relock_symbols > LOOPS_SYMBOL_LIMIT)
    reason = $sformatf("relock took %0d symbols", relock_symbols);
  else if (losses < 1 || relocks < 1)
    reason = $sformatf("%0d loss events and %0d relocks counted", losses, relocks);
  else if (kind == "range" && loops_range_errors == 0) reason = "no timing range error";
  loops_judge_ber("after the relock", bits, errors, reason);
  if (reason == "" && input_stalls != 0)
    reason = $sformatf("%0d cycles without ADC samples", input_stalls);
  loops_judge_model(reason);
endtask

// One-symbol timing slip each way, corrected by the alignment monitor
task automatic loops_slip(output string reason);
  longint symbols, back, bits, errors, from;
  int steps_before, steps_after;
  real shift[2] = '{2.0, 0.0};
  loops_channel(0.6, 1.1, 0.0);
  loops_cold_start(symbols);
  loops_ber(1, 1, bits, errors);
  reason = "";
  loops_judge_ber("after the cold start", bits, errors, reason);
  for (int k = 0; k < 2 && reason == ""; k++) begin
    apb_read(tb_reg("MON_ALIGN"), steps_before);
    @(negedge clk);
    loops_channel_shift(shift[k]);
    loops_align_window = 1'b1;
    from = cycle;
    $display("[%0d] every lane moved to %.0f samples", cycle, shift[k]);
    loops_relock(from, back);
    loops_align_window = 1'b0;
    apb_read(tb_reg("MON_ALIGN"), steps_after);
    $display("[%0d] %0d alignment steps, %0d later and %0d earlier so far", cycle,
             steps_after - steps_before, loops_align_late, loops_align_early);
    loops_ber(2, 2, bits, errors);
    if (steps_after - steps_before != 1)
      reason = $sformatf("%0d alignment steps for one slip", steps_after - steps_before);
    loops_judge_ber("after the slip", bits, errors, reason);
  end
  if (reason == "" && (loops_align_late != 1 || loops_align_early != 1))
    reason = $sformatf("%0d later and %0d earlier steps, one of each expected", loops_align_late,
                       loops_align_early);
  loops_judge_model(reason);
endtask

// Carrier step to the range edge, which moves the delay of the dispersion filter.
// At P = 32 the step runs from -1.25 to +1.25 GHz, because 2.5 GHz is past the 0.125 turn per
// symbol that the coarse estimator resolves. The delay then moves as far as for a step from 0 to
// 2.5 GHz at full width.
task automatic loops_cd_edge(output string reason);
  longint symbols, relock_symbols, bits, errors, from;
  real cfo_start, cfo_end, delay_start, delay_end, clock_start, moved, expected, residual;
  real edge_hz = P == 32 ? 1.25e9 : 2.5e9;
  longint sf_bits, sf_errors;
  int judge_sf;
  loops_cd_ps_nm = loops_dispersion(real'(S));
  loops_bank_cd_ps_nm = loops_cd_ps_nm;
  loops_channel(0.6, 1.1, P == 32 ? -edge_hz : 0.0);
  loops_cold_start(symbols);
  loops_ber(1, 1, bits, errors);
  reason = "";
  loops_judge_ber("after the cold start", bits, errors, reason);
  if (reason != "") return;

  // Step the carrier to the range edge and let the receiver find the frame again
  @(negedge clk);
  from = cycle;
  delay_start = loops_nco_delay(int'(u_dut.tim_status));
  clock_start = loops_clock_delay;
  loops_adjust = 0;
  loops_range_errors = 0;
  cfo_start = msl_channel_get_param(channel, "cfo_hz");
  if ($value$plusargs("edge_ghz=%f", cfo_end)) cfo_end = cfo_end * 1.0e9;
  else cfo_end = edge_hz;
  channel_set(channel, "cfo_hz", cfo_end);
  $display("[%0d] carrier stepped from %.3f to %.3f GHz, NCO delay %.3f samples", cycle,
           cfo_start / 1.0e9, cfo_end / 1.0e9, delay_start);
  loops_relock(from, relock_symbols);
  expected = -(loops_bank_delay(cfo_end) - loops_bank_delay(cfo_start));

  // Judge after as many blocks as the small build takes for four superframes, so every build
  // gives its loops the same number of updates, and trace the delay on the way
  bits = 0;
  errors = 0;
  judge_sf = LOOPS_EDGE_BLOCKS / BLOCKS_PER_SF;
  if (judge_sf < 4) judge_sf = 4;
  for (int k = 1; k <= judge_sf; k++) begin
    loops_ber(0, 1, sf_bits, sf_errors);
    if (k > judge_sf - 2) begin
      bits += sf_bits;
      errors += sf_errors;
    end
    residual = loops_nco_delay(int'(u_dut.tim_status)) - delay_start + loops_clock_delay -
        clock_start - expected;
    residual = residual - 2.0 * $floor(residual / 2.0 + 0.5);
    $display("[%0d] superframe %0d after the relock, %.3f samples off, frequency error %.1f units",
             cycle, k, residual, loops_freq_error() / LOOPS_UNIT_HZ);
  end
  delay_end = loops_nco_delay(int'(u_dut.tim_status));

  // Judge the delay within one symbol. The integral path moves the sampling clock, so a static
  // delay step ends up in the clock phase and not in the NCO, and the alignment step restores
  // whole symbols.
  moved = delay_end - delay_start + loops_clock_delay - clock_start;
  residual = moved - expected;
  residual = residual - 2.0 * $floor(residual / 2.0 + 0.5);
  $display("[%0d] NCO delay %.3f samples (%0d of alignment steps), sampling clock moved %.3f samples, delay added %.3f samples, bank group delay change %.3f samples, %.3f samples off within one symbol",
           cycle, delay_end, loops_adjust, loops_clock_delay - clock_start, moved, -expected,
           residual);
  loops_judge_ber("at the range edge", bits, errors, reason);
  if (reason == "" && loops_range_errors != 0) reason = "timing range error after the step";
  else if (reason == "" && (residual > LOOPS_DELAY_TOLERANCE || -residual > LOOPS_DELAY_TOLERANCE))
    reason = $sformatf("receiver delay moved %.3f samples, %.3f expected (%.3f off within one symbol)",
                       moved, expected, residual);
  loops_judge_model(reason);
endtask

// NCO delay D + mu of a TIM_STATUS word, in samples
function automatic real loops_nco_delay(input int status);
  return real'($signed(status[25:16])) + real'(status[15:0]) / 65536.0;
endfunction

// Skew change at a commit under traffic
task automatic loops_ingest_commit(output string reason);
  longint symbols, bits, errors, apply_cycle;
  int sf, lead, delay, status, losses_start, losses_end;
  loops_channel(0.6, 1.1, 0.0);
  loops_cold_start(symbols);
  loops_ber(1, 1, bits, errors);
  reason = "";
  loops_judge_ber("after the cold start", bits, errors, reason);
  if (reason != "") return;

  // Move every lane by a quarter sample at a named superframe
  apb_read(tb_reg("MON_LOCK_LOSS"), losses_start);
  for (int k = 0; k < 4; k++)
    apb_write(tb_reg("CFG_SKEW0") + 4 * k, loops_skew_code(loops_skew[k]) + 16);
  loops_ing_apply = -1;
  loops_tim_commit = -1;
  tb_ber_restart(ber);
  loops_arm(sf);
  $display("[%0d] skew commit armed for superframe %0d", cycle, sf);
  while (loops_tim_commit < 0) begin
    if (cycle > max_cycles) finish(1'b0, "commit tag never reached the timing output");
    @(posedge clk);
  end
  apb_read(tb_reg("TIM_STATUS"), status);
  delay = $signed(status[25:16]);
  lead = int'(loops_tim_commit - loops_ing_apply);
  loops_commit_wait();
  loops_ber(1, 2, bits, errors);
  apb_read(tb_reg("MON_LOCK_LOSS"), losses_end);
  $display("[%0d] ingest apply in cycle %0d, commit tag on tim_tag in cycle %0d, lead %0d cycles (specified %0d), integer delay %0d samples",
           cycle, loops_ing_apply, loops_tim_commit, lead, 3 + L_ING + L_TIM, delay);
  if (loops_ing_apply < 0) reason = "no ingest apply seen";
  else if (lead != 3 + L_ING + L_TIM)
    reason = $sformatf("ingest apply %0d cycles ahead of the commit tag, specified %0d", lead,
                       3 + L_ING + L_TIM);
  else if (losses_end != losses_start) reason = "lock lost at the commit";
  else if (missing_blocks != 0 || bubbles != 0)
    reason = $sformatf("%0d blocks missing and %0d bubbles in the stream", missing_blocks, bubbles);
  loops_judge_ber("across the commit", bits, errors, reason);
  loops_judge_model(reason);
endtask

task automatic run_loops();
  string name, reason;
  real theta;

  // Draw the channel rotation from the seed
  void'($urandom(seed));
  theta = 0.2 + 1.1 * real'($urandom % 1000) / 1000.0;
  loops_cd_ps_nm = loops_dispersion(P == 64 ? 3.0 : 4.0);
  loops_bank_cd_ps_nm = 0.0;

  if (!$value$plusargs("case=%s", name)) name = "converge";
  $display("[%0d] loops case %s", cycle, name);
  case (name)
    "converge": begin
      loops_twin = msl_rx_model_new(P);
      if (loops_twin == null) finish(1'b0, "second chained model unavailable");
      loops_converge(theta, reason);
    end
    "hold_qpsk": loops_hold_qpsk(theta, reason);
    "exchanged": loops_exchanged(reason);
    "signal", "frame", "range": loops_relock_case(name, reason);
    "slip": loops_slip(reason);
    "cd_edge": loops_cd_edge(reason);
    "ingest": loops_ingest_commit(reason);
    default: reason = {"unknown loops case ", name};
  endcase
  finish(reason == "", reason);
endtask
