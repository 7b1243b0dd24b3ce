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

// Snapshots of a locked receiver at fixed intervals, the row phases judged between them
task automatic run_taps();
  string  name, reason;
  int     format, snapshots, settle_blocks, word, loss_before, loss_after, probe_total;
  int     over_limit;
  real    esn0_db, cfo_ghz, offset_hz, energy;
  real    old_re[EQ_TAP_COUNT], old_im[EQ_TAP_COUNT], new_re[EQ_TAP_COUNT], new_im[EQ_TAP_COUNT];
  real    turn[2], total[2], largest[2];
  longint release_cycle, next_snap;

  // Read the case
  if (!$value$plusargs("format=%s", name)) name = "qpsk";
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 12.0;
  if (!$value$plusargs("cfo_ghz=%f", cfo_ghz)) cfo_ghz = 1.0;
  if (!$value$plusargs("snapshots=%d", snapshots)) snapshots = 9;
  if (!$value$plusargs("settle_blocks=%d", settle_blocks)) settle_blocks = FORMAT_SETTLE_BLOCKS;
  format = format_code(name);
  if (format < 0 || !FMT_SUPPORT[format]) finish(1'b0, {"format not supported: ", name});
  $display("[%0d] %s, Es/N0 %.1f dB, offset %.2f GHz, %0d snapshots %0d symbols apart, turn limit %.2f rad",
           cycle, name, esn0_db, cfo_ghz, snapshots, TAPS_INTERVAL_SYMBOLS, TAPS_TURN_LIMIT);

  // Cold start on the acceptance channel with a carrier offset
  acceptance_channel(channel, format, esn0_db);
  channel_set(channel, "cfo_hz", cfo_ghz * 1.0e9);
  channel_on = 1'b1;
  reset_all();
  release_cycle = cycle - 8;
  program_receiver(format, 0.0, real'(FORMAT_BANK_DELAY));
  wait_lock(FORMAT_LOCK_LIMIT - (cycle - release_cycle));
  apb_read(tb_reg("MON_LOCK_LOSS"), loss_before);

  // Let the loops settle
  repeat (settle_blocks) @(posedge clk);

  // Take the snapshots on a fixed grid of cycles
  total = '{0.0, 0.0};
  largest = '{0.0, 0.0};
  over_limit = 0;
  next_snap = cycle;
  for (int k = 0; k < snapshots; k++) begin
    while (cycle < next_snap) @(posedge clk);
    next_snap += TAPS_INTERVAL_CYCLES;
    tap_snapshot(new_re, new_im);
    apb_read(tb_reg("FRQ_EST"), word);
    offset_hz = real'(word) / 16777216.0 * P * 480.0e6;
    if (k > 0) begin
      for (int row = 0; row < 2; row++) begin
        turn[row] = row_turn(row, new_re, new_im, old_re, old_im, energy);
        if (energy == 0.0) finish(1'b0, $sformatf("row %0d of the snapshot is all zero", row));
        total[row] += turn[row];
        if ((turn[row] < 0.0 ? -turn[row] : turn[row]) > largest[row])
          largest[row] = turn[row] < 0.0 ? -turn[row] : turn[row];
        if (turn[row] > TAPS_TURN_LIMIT || turn[row] < -TAPS_TURN_LIMIT) over_limit++;
      end
      $display("[%0d] snapshot %0d: row X turned %.4f rad, row Y %.4f rad (%.0f and %.0f Hz), frequency word %.3f MHz from the channel",
               cycle, k, turn[0], turn[1],
               turn[0] / (2.0 * TAPS_PI * TAPS_INTERVAL_SYMBOLS) * P * 480.0e6,
               turn[1] / (2.0 * TAPS_PI * TAPS_INTERVAL_SYMBOLS) * P * 480.0e6,
               (offset_hz - cfo_ghz * 1.0e9) / 1.0e6);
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
  $display("[%0d] row X turned %.4f rad in all, at most %.4f per interval; row Y %.4f in all, at most %.4f; %0d intervals over %.2f rad",
           cycle, total[0], largest[0], total[1], largest[1], over_limit, TAPS_TURN_LIMIT);
  $display("[%0d] %0d beats, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches, %0d losses of lock",
           cycle, beats, mismatches, apb_mismatches, probe_total, loss_after - loss_before);

  // Judge
  reason = "";
  if (mismatches != 0) reason = $sformatf("%0d LLR stream mismatches against the model", mismatches);
  else if (apb_mismatches != 0) reason = $sformatf("%0d APB mismatches against the model", apb_mismatches);
  else if (probe_total != 0) reason = $sformatf("%0d unit boundary mismatches against the model", probe_total);
  else if (apb_errors != 0) reason = $sformatf("%0d APB transfers refused", apb_errors);
  else if (loss_after != loss_before) reason = $sformatf("%0d losses of lock", loss_after - loss_before);
  else if (snapshots < 2) reason = "fewer than two snapshots";
  else if (over_limit != 0)
    reason = $sformatf("common tap phase turned by up to %.4f rad (X) and %.4f rad (Y) between snapshots, limit %.2f",
                       largest[0], largest[1], TAPS_TURN_LIMIT);
  finish(reason == "", reason);
endtask
