// Equalizer tap phase after lock

// Snapshots 131,072 symbols apart, sixteen superframes, which leaves time to read every tap
// between two snapshots in the large build
localparam int TAPS_INTERVAL_SYMBOLS = 131072;
localparam int TAPS_INTERVAL_CYCLES = TAPS_INTERVAL_SYMBOLS / P;

// Testbench bound on the turn of a row's common tap phase between two snapshots. 0.1 rad in
// 131,072 symbols is a residual offset of 1.2e-7 cycle per symbol, which the carrier recovery
// would never notice, so a larger turn means that the taps follow a frequency error.
localparam real TAPS_TURN_LIMIT = 0.1;
localparam real TAPS_PI = 3.14159265358979;

// Testbench bound on the BER of an interval against the first one, the factor that the
// specification allows after a reconfiguration. The spread of both counts, FORMAT_SIGMAS of it,
// is allowed on top, so that the bound also holds at the few errors per interval of 12 dB.
localparam real TAPS_BER_RATIO = 1.5;

// Snapshot taps of the xx, xy, yx and yy filters, real and imaginary parts
task automatic tap_snapshot(output real re[EQ_TAP_COUNT], output real im[EQ_TAP_COUNT]);
  int value;
  apb_write(tb_reg("CMD"), tb_reg("CMD_EQ_SNAP"));
  for (int tap = 0; tap < EQ_TAP_COUNT; tap++) begin
    apb_write(tb_reg("EQ_TAP_ADDR"), tap);
    apb_read(tb_reg("EQ_TAP_DATA"), value);
    re[tap] = real'($signed(value[15:0]));
    im[tap] = real'($signed(value[31:16]));
  end
endtask

// Turn of the common phase of one row (xx and xy, or yx and yy) from one snapshot to the next,
// the angle of the sum of new taps times conjugate old taps
function automatic real row_turn(input int row, input real new_re[EQ_TAP_COUNT],
                                 input real new_im[EQ_TAP_COUNT], input real old_re[EQ_TAP_COUNT],
                                 input real old_im[EQ_TAP_COUNT], output real energy);
  real sum_re = 0.0, sum_im = 0.0;
  energy = 0.0;
  for (int tap = 2 * row * EQ_TAPS; tap < 2 * (row + 1) * EQ_TAPS; tap++) begin
    sum_re += new_re[tap] * old_re[tap] + new_im[tap] * old_im[tap];
    sum_im += new_im[tap] * old_re[tap] - new_re[tap] * old_im[tap];
    energy += new_re[tap] * new_re[tap] + new_im[tap] * new_im[tap];
  end
  return $atan2(sum_im, sum_re);
endfunction

// Wrap an angle into -pi to pi
function automatic real wrap_angle(input real angle);
  while (angle > TAPS_PI) angle -= 2.0 * TAPS_PI;
  while (angle < -TAPS_PI) angle += 2.0 * TAPS_PI;
  return angle;
endfunction

function automatic real magnitude(input real value);
  return value < 0.0 ? -value : value;
endfunction

// Snapshots of a locked receiver at fixed intervals, the row phases and the BER judged between
// them
task automatic run_taps();
  string  name, reason;
  int     format, snapshots, settle_blocks, word, loss_before, loss_after, probe_total;
  int     over_limit, ber_over, worst_interval, bits_per_symbol;
  real    esn0_db, cfo_ghz, offset_hz, energy, y_phase, y_hz;
  real    old_re[EQ_TAP_COUNT], old_im[EQ_TAP_COUNT], new_re[EQ_TAP_COUNT], new_im[EQ_TAP_COUNT];
  real    turn[3], total[3], largest[3];
  real    ber_first, ber_interval, ber_limit, ber_worst, ber_all, theory, theory_limit;
  real    budget_limit;
  longint release_cycle, next_snap;
  longint bits_mark, errors_mark, bits_start, errors_start, unmatched_start;
  longint bits_all, errors_all, unmatched_all;
  longint interval_bits, interval_errors, bits_first, errors_first;

  // Read the case
  if (!$value$plusargs("format=%s", name)) name = "qpsk";
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 12.0;
  if (!$value$plusargs("cfo_ghz=%f", cfo_ghz)) cfo_ghz = 1.0;
  if (!$value$plusargs("y_phase=%f", y_phase)) y_phase = 0.0;
  if (!$value$plusargs("y_hz=%f", y_hz)) y_hz = 0.0;
  if (!$value$plusargs("snapshots=%d", snapshots)) snapshots = 9;
  if (!$value$plusargs("settle_blocks=%d", settle_blocks)) settle_blocks = FORMAT_SETTLE_BLOCKS;
  format = format_code(name);
  if (format < 0 || !FMT_SUPPORT[format]) finish(1'b0, {"format not supported: ", name});
  bits_per_symbol = format == 0 ? 2 : (format == 1 ? 4 : (format == 2 ? 5 : 6));
  theory = tb_ber_theory(format, esn0_db);
  theory_limit = tb_ber_theory(format, esn0_db - format_budget_db(format));
  $display("[%0d] %s, Es/N0 %.1f dB, offset %.2f GHz, %0d snapshots %0d symbols apart, turn limit %.2f rad",
           cycle, name, esn0_db, cfo_ghz, snapshots, TAPS_INTERVAL_SYMBOLS, TAPS_TURN_LIMIT);
  $display("[%0d] Y polarization turned against X by %.3f rad and %.0f Hz, AWGN theory BER %.3e, budget %.1f dB (%.3e)",
           cycle, y_phase, y_hz, theory, format_budget_db(format), theory_limit);

  // Cold start on the acceptance channel with a carrier offset
  acceptance_channel(channel, format, esn0_db);
  channel_set(channel, "cfo_hz", cfo_ghz * 1.0e9);
  channel_set(channel, "y_carrier_phase", y_phase);
  channel_set(channel, "y_carrier_hz", y_hz);
  channel_on = 1'b1;
  reset_all();
  release_cycle = cycle - 8;
  program_receiver(format, 0.0, real'(FORMAT_BANK_DELAY));
  wait_lock(FORMAT_LOCK_LIMIT - (cycle - release_cycle));
  apb_read(tb_reg("MON_LOCK_LOSS"), loss_before);

  // Let the loops settle
  repeat (settle_blocks) @(posedge clk);

  // Take the snapshots on a fixed grid of cycles. Turn 2 is that of row Y against row X.
  total = '{0.0, 0.0, 0.0};
  largest = '{0.0, 0.0, 0.0};
  over_limit = 0;
  ber_first = 0.0;
  ber_worst = 0.0;
  ber_over = 0;
  worst_interval = 0;
  next_snap = cycle;
  for (int k = 0; k < snapshots; k++) begin
    while (cycle < next_snap) @(posedge clk);
    next_snap += TAPS_INTERVAL_CYCLES;
    tap_snapshot(new_re, new_im);
    apb_read(tb_reg("FRQ_EST"), word);
    offset_hz = real'(word) / 16777216.0 * P * 480.0e6;
    interval_bits = tb_ber_value(ber, "bits") - bits_mark;
    interval_errors = tb_ber_value(ber, "errors") - errors_mark;
    bits_mark = tb_ber_value(ber, "bits");
    errors_mark = tb_ber_value(ber, "errors");
    if (k == 0) begin
      bits_start = bits_mark;
      errors_start = errors_mark;
      unmatched_start = tb_ber_value(ber, "unmatched");
    end

    // Judge the turn of each row and of the two rows apart
    if (k > 0) begin
      for (int row = 0; row < 2; row++) begin
        turn[row] = row_turn(row, new_re, new_im, old_re, old_im, energy);
        if (energy == 0.0) finish(1'b0, $sformatf("row %0d of the snapshot is all zero", row));
      end
      turn[2] = wrap_angle(turn[1] - turn[0]);
      for (int which = 0; which < 3; which++) begin
        total[which] += turn[which];
        if (magnitude(turn[which]) > largest[which]) largest[which] = magnitude(turn[which]);
        if (magnitude(turn[which]) > TAPS_TURN_LIMIT) over_limit++;
      end
      $display("[%0d] snapshot %0d: row X turned %.4f rad, row Y %.4f rad (%.0f and %.0f Hz), Y against X %.4f rad, frequency word %.3f MHz from the channel",
               cycle, k, turn[0], turn[1],
               turn[0] / (2.0 * TAPS_PI * TAPS_INTERVAL_SYMBOLS) * P * 480.0e6,
               turn[1] / (2.0 * TAPS_PI * TAPS_INTERVAL_SYMBOLS) * P * 480.0e6, turn[2],
               (offset_hz - cfo_ghz * 1.0e9) / 1.0e6);

      // Judge the BER of the interval against the first one
      if (interval_bits == 0) finish(1'b0, $sformatf("no payload bits scored before snapshot %0d", k));
      ber_interval = real'(interval_errors) / real'(interval_bits);
      if (k == 1) begin
        ber_first = ber_interval;
        bits_first = interval_bits;
        errors_first = interval_errors > 0 ? interval_errors : 1;
      end
      ber_limit = TAPS_BER_RATIO * ber_first + FORMAT_SIGMAS * $sqrt(
          bits_per_symbol * real'(errors_first) / real'(bits_first) *
          (TAPS_BER_RATIO / real'(interval_bits) + TAPS_BER_RATIO * TAPS_BER_RATIO / real'(bits_first)));
      if (k > 1 && ber_interval > ber_limit) ber_over++;
      if (ber_interval > ber_worst) begin
        ber_worst = ber_interval;
        worst_interval = k;
      end
      $display("[%0d] snapshot %0d: BER %.3e (%0d errors in %0d bits)%s", cycle, k, ber_interval,
               interval_errors, interval_bits,
               k == 1 ? ", the steady state" : $sformatf(", limit %.3e", ber_limit));
    end else begin
      $display("[%0d] first snapshot, frequency word %.3f MHz from the channel", cycle,
               (offset_hz - cfo_ghz * 1.0e9) / 1.0e6);
    end
    old_re = new_re;
    old_im = new_im;
  end

  // Report
  apb_read(tb_reg("MON_LOCK_LOSS"), loss_after);
  probe_total = 0;
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  unmatched_all = tb_ber_value(ber, "unmatched") - unmatched_start;
  bits_all = bits_mark - bits_start;
  errors_all = errors_mark - errors_start;
  ber_all = bits_all > 0 ? real'(errors_all) / real'(bits_all) : 0.0;
  budget_limit = theory_limit + FORMAT_SIGMAS * $sqrt(theory_limit * bits_per_symbol /
                                                      real'(bits_all > 0 ? bits_all : 1));
  $display("[%0d] row X turned %.4f rad in all, at most %.4f per interval; row Y %.4f in all, at most %.4f; Y against X %.4f in all, at most %.4f; %0d turns over %.2f rad",
           cycle, total[0], largest[0], total[1], largest[1], total[2], largest[2], over_limit,
           TAPS_TURN_LIMIT);
  $display("[%0d] %0d beats, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches, %0d losses of lock",
           cycle, beats, mismatches, apb_mismatches, probe_total, loss_after - loss_before);
  $display("[%0d] BER %.3e over the snapshots (%0d errors in %0d bits, limit %.3e), worst interval %0d at %.3e, %0d intervals over %.1f times the steady state, %0d blocks matching no sent superframe",
           cycle, ber_all, errors_all, bits_all, budget_limit, worst_interval, ber_worst, ber_over,
           TAPS_BER_RATIO, unmatched_all);

  // Judge
  reason = "";
  if (mismatches != 0) reason = $sformatf("%0d LLR stream mismatches against the model", mismatches);
  else if (apb_mismatches != 0) reason = $sformatf("%0d APB mismatches against the model", apb_mismatches);
  else if (probe_total != 0) reason = $sformatf("%0d unit boundary mismatches against the model", probe_total);
  else if (apb_errors != 0) reason = $sformatf("%0d APB transfers refused", apb_errors);
  else if (loss_after != loss_before) reason = $sformatf("%0d losses of lock", loss_after - loss_before);
  else if (snapshots < 2) reason = "fewer than two snapshots";
  else if (over_limit != 0)
    reason = $sformatf("common tap phase turned by up to %.4f rad (X), %.4f rad (Y) and %.4f rad (Y against X) between snapshots, limit %.2f",
                       largest[0], largest[1], largest[2], TAPS_TURN_LIMIT);
  else if (unmatched_all != 0)
    reason = $sformatf("%0d blocks match no sent superframe", unmatched_all);
  else if (ber_over != 0)
    reason = $sformatf("BER of interval %0d %.3e, over %.1f times the steady state %.3e",
                       worst_interval, ber_worst, TAPS_BER_RATIO, ber_first);
  else if (ber_all > budget_limit)
    reason = $sformatf("BER %.3e above %.3e, the budget of %.1f dB plus %.0f sigma", ber_all,
                       budget_limit, format_budget_db(format), FORMAT_SIGMAS);
  finish(reason == "", reason);
endtask
