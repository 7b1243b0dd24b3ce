// Reconfiguration at a named superframe

localparam int IRQ_COMMIT_CANCELLED = 1 << 2;
localparam int IRQ_LOCK_LOST = 1 << 4;
localparam int COMMIT_BUSY = 7;
localparam int COMMIT_CD_WRITABLE = 1 << 3;
localparam int CFG_MODE_A_LSB = 4;
localparam int CFG_MODE_BANK_LSB = 8;
localparam int RECONFIG_LOCK_LIMIT = 60000;
localparam real RECONFIG_RATIO_LIMIT = 1.5;

// Fewer errors than this in a steady-state window leave the ratio unstated
localparam int RECONFIG_MIN_ERRORS = 100;

// Superframes skipped after the one following a boundary before steady state is taken
localparam int RECONFIG_SETTLE = 2;

// Quadrant step of a switch with a slip, one quadrant on X inside pilot period 100 of the first
// superframe of the new format. The pulse tails carry the step into the four symbols before
// it, and the symbols up to the next pilot are turned until that pilot corrects them, so those
// X symbols are left out of the count.
localparam int SWITCH_SLIP_PILOT = 100;
localparam int SWITCH_SLIP_LANE = 15;
localparam int SWITCH_SLIP_ISI = 4;

localparam real LIGHT_SPEED = 299792458.0;
localparam real WAVELENGTH_NM = 1550.0;

// Output stream, counted in superframes from the first superframe start after lock
bit     reconfig_on = 1'b0;
int     out_sf = -1;
longint sf_bits[int];
longint sf_errors[int];
int     sf_formats[int];
int     boundaries[$];
int     commits_waiting = 0;
longint scored_bits = 0;
longint scored_errors = 0;

// Beat accepted at the last rising edge
bit     beat_taken = 1'b0;
int     beat_format;
bit     beat_start;

// Sent superframe of the first beat of each output superframe, and the format switches of the
// transmitter by sent superframe
int     sf_tx[int];
longint switch_sent_sf[$];
int     switch_sent_format[$];
int     initial_format = 0;
longint format_beat_errors = 0;
longint beats_seen = 0;

// Options of a judged format switch
bit     switch_esn0_step = 1'b0;
real    switch_esn0_db;
bit     switch_slip = 1'b0;

// Current active setting and results
int     active_format;
int     active_a;
int     active_bank;
int     reconfig_failures = 0;
string  reconfig_reason = "";
string  ratio_lines[$];

always @(posedge clk) begin
  beat_taken  <= compare_on && m_axis_tvalid && m_axis_tready;
  beat_format <= int'(m_axis_tuser[TUSER_FMT_LSB+:2]);
  beat_start  <= m_axis_tuser[TUSER_SFS];
end

// The model and the bit counter are settled by the falling edge
always @(negedge clk) begin
  if (reconfig_on) begin
    int     values[PROBE_MAX];
    longint bits, errors;

    // Count the commit block leaving the frame unit of the chained model
    void'(msl_rx_model_probe(model, F_FRM_X + 2, values));
    if ((values[0] & (1 << TAG_VALID)) != 0 && (values[0] & (1 << TAG_COMMIT)) != 0)
      commits_waiting++;

    // Score the beat against its superframe
    if (beat_taken) begin
      longint sent_sf, scored_beats;
      bits   = tb_ber_value(ber, "bits");
      errors = tb_ber_value(ber, "errors");

      // Check the format field against the switches of the transmitter
      scored_beats = tb_ber_value(ber, "beats");
      sent_sf = tb_ber_value(ber, "last_tx_sf");
      if (scored_beats != beats_seen && sent_sf >= 0) begin
        int expect_format = initial_format;
        foreach (switch_sent_sf[k]) if (sent_sf >= switch_sent_sf[k]) expect_format = switch_sent_format[k];
        if (beat_format != expect_format) begin
          format_beat_errors++;
          if (format_beat_errors <= REPORT_LIMIT)
            $display("[%0d] beat of sent superframe %0d carries format %0d, expected %0d", cycle,
                     sent_sf, beat_format, expect_format);
        end
      end
      beats_seen = scored_beats;

      if (beat_start) begin
        out_sf++;
        sf_bits[out_sf] = 0;
        sf_errors[out_sf] = 0;
        sf_formats[out_sf] = 0;
        sf_tx[out_sf] = int'(sent_sf);
        if (commits_waiting > 0) begin
          boundaries.push_back(out_sf);
          commits_waiting--;
          $display("[%0d] commit block leaves as the start of output superframe %0d", cycle,
                   out_sf);
        end
      end
      if (out_sf >= 0) begin
        sf_bits[out_sf] += bits - scored_bits;
        sf_errors[out_sf] += errors - scored_errors;
        sf_formats[out_sf] |= 1 << beat_format;
      end
      scored_bits   = bits;
      scored_errors = errors;
    end
  end
end

task automatic reconfig_fail(input string reason);
  reconfig_failures++;
  if (reconfig_reason == "") reconfig_reason = reason;
  $display("[%0d] ERROR: %s", cycle, reason);
endtask

function automatic int mode_word(input int format, input int a_code, input int bank);
  return format | (a_code << CFG_MODE_A_LSB) | (bank << CFG_MODE_BANK_LSB);
endfunction

// Dispersion in ps/nm whose phase curvature theta / pi spans the given samples
function automatic real cd_for_span(input real samples);
  real fs = 2.0 * P * 480.0e6;
  real lambda = WAVELENGTH_NM * 1.0e-9;
  return samples * LIGHT_SPEED / (lambda * lambda * fs * fs) * 1.0e3;
endfunction

function automatic longint tx_superframe(input longint symbol);
  return (longint'(sf_offset) + symbol) / SF_LEN;
endfunction

// Wait until every beat of an output superframe has been scored
task automatic wait_out_sf(input int last);
  while (out_sf <= last) @(posedge clk);
  @(negedge clk);
endtask

function automatic void window(input int first, input int count, output longint bits,
                               output longint errors);
  bits   = 0;
  errors = 0;
  for (int k = first; k < first + count; k++) begin
    if (sf_bits.exists(k)) begin
      bits += sf_bits[k];
      errors += sf_errors[k];
    end
  end
endfunction

function automatic real ber_of(input longint errors, input longint bits);
  return bits > 0 ? real'(errors) / real'(bits) : 0.0;
endfunction

// Read the superframe number and block index of the tag now issued, as of a given cycle
task automatic timer_at(input longint at, output int sf, output int bidx);
  int     timer_word;
  longint timer_cycle, count_cycle;
  apb_read(tb_reg("TIMER"), timer_word);
  timer_cycle = cycle - 2;
  apb_read(tb_reg("SF_COUNT"), sf);
  count_cycle = cycle - 2;
  bidx = (timer_word & 'hff) - int'(timer_cycle - at);

  // Refer the count to the cycle of the block index
  if ((timer_word & 'hff) + int'(count_cycle - timer_cycle) >= BLOCKS_PER_SF) sf--;
  while (bidx < 0) begin
    bidx += BLOCKS_PER_SF;
    sf--;
  end
endtask

// Wait for the ADC block that carries the start of a sent superframe and name the receiver
// superframe that the sent superframe after it becomes. The sent start reaches the timer tag
// about L_ING + L_TIM blocks later, which must fall in the second half of a superframe.
task automatic pair_next_superframe(input int next_format, output int target,
                                    output longint first_block, output longint next_sent_sf);
  longint emitted, start_sf, generated;
  longint start_cycle;
  int sf, bidx, lead;

  emitted  = longint'(msl_channel_get_param(channel, "adc_block"));
  start_sf = tx_superframe(emitted * P - 1);
  while (tx_superframe(emitted * P - 1) == start_sf) begin
    @(negedge clk);
    emitted = longint'(msl_channel_get_param(channel, "adc_block"));
  end
  start_cycle = cycle;

  // Switch the transmitter at the next superframe start, which it has not generated yet
  generated   = longint'(msl_channel_get_param(channel, "tx_symbol"));
  if (tx_superframe(generated) != tx_superframe(emitted * P - 1))
    finish(1'b0, "channel generator already past the next superframe start");
  if (next_format >= 0) channel_set(channel, "next_format", real'(next_format));

  timer_at(start_cycle, sf, bidx);
  lead = BLOCKS_PER_SF - bidx;
  $display("[%0d] sent superframe start on the ADC ports %0d blocks ahead of the receiver superframe %0d",
           cycle, lead, sf + 1);
  if (lead < 4 || lead > BLOCKS_PER_SF / 2)
    finish(1'b0, $sformatf("sent and received superframes not paired (lead %0d blocks)", lead));
  target = sf + 2;
  next_sent_sf = tx_superframe(emitted * P - 1) + 1;
  first_block = (next_sent_sf * SF_LEN - sf_offset) / P;
endtask

task automatic arm_commit(input int target);
  int status;
  $display("[%0d] arming a commit for superframe %0d", cycle, target);
  apb_write(tb_reg("COMMIT_SF"), target);
  apb_read(tb_reg("COMMIT_STATUS"), status);
  if ((status & tb_reg("COMMIT_STATUS_PENDING")) == 0)
    finish(1'b0, $sformatf("commit for superframe %0d not pending (status %h)", target, status));
endtask

task automatic check_locked(input string when);
  int status;
  apb_read(tb_reg("SEQ_STATUS"), status);
  if ((status & 'hf) != LOCKED_STEP)
    reconfig_fail($sformatf("sequencer in step %0d %s", status & 'hf, when));
endtask

// Find the boundary at the output and judge the superframes around it
task automatic judge_change(input string kind, input int old_format, input int new_format,
                            input int steady, input bit bounded);
  int     seen, boundary;
  longint before_bits, before_errors, after_bits, after_errors, steady_bits, steady_errors;
  real    ber_before, ber_after, ber_steady, ratio;
  string  line;

  seen = boundaries.size();
  while (boundaries.size() == seen) @(posedge clk);
  boundary = boundaries[$];
  wait_out_sf(boundary + RECONFIG_SETTLE + steady);
  check_locked({"after the ", kind, " change"});

  // The commit block must start the output superframe of the first sent superframe of the new
  // format
  if (kind == "format" && switch_sent_sf.size() != 0 && sf_tx.exists(boundary) &&
      sf_tx[boundary] != int'(switch_sent_sf[$]))
    reconfig_fail($sformatf("format change: boundary at sent superframe %0d, transmitter switched at %0d",
                            sf_tx[boundary], switch_sent_sf[$]));

  // Check the format of every beat on both sides of the boundary
  for (int k = boundary - steady; k <= boundary + RECONFIG_SETTLE + steady; k++) begin
    int expect_format;
    expect_format = k < boundary ? old_format : new_format;
    if (sf_formats.exists(k) && sf_formats[k] != (1 << expect_format))
      reconfig_fail($sformatf("%s change: output superframe %0d carries formats %b, expected %0d",
                              kind, k - boundary, sf_formats[k], expect_format));
  end

  window(boundary - steady, steady, before_bits, before_errors);
  window(boundary, 1, after_bits, after_errors);
  window(boundary + 1 + RECONFIG_SETTLE, steady, steady_bits, steady_errors);
  ber_before = ber_of(before_errors, before_bits);
  ber_after  = ber_of(after_errors, after_bits);
  ber_steady = ber_of(steady_errors, steady_bits);
  $display("[%0d] %s change: BER %.3e (%0d in %0d bits) before, %.3e (%0d in %0d) in the superframe after the boundary, %.3e (%0d in %0d) in steady state",
           cycle, kind, ber_before, before_errors, before_bits, ber_after, after_errors,
           after_bits, ber_steady, steady_errors, steady_bits);
  if (after_bits == 0 || steady_bits == 0) begin
    reconfig_fail($sformatf("%s change: no bits scored around the boundary", kind));
    return;
  end
  if (!bounded) return;

  if (steady_errors < RECONFIG_MIN_ERRORS) begin
    reconfig_fail($sformatf("%s change: %0d steady-state errors are too few to state the ratio",
                            kind, steady_errors));
    return;
  end
  ratio = ber_after / ber_steady;
  line  = $sformatf("%s: ratio %.3f (%0d errors in %0d bits after the boundary, steady state %.3e over %0d bits)",
                   kind, ratio, after_errors, after_bits, ber_steady, steady_bits);
  ratio_lines.push_back(line);
  $display("[%0d] %s change: BER ratio %.3f, limit %.1f", cycle, kind, ratio, RECONFIG_RATIO_LIMIT);

  // Report the superframes left out before steady state
  for (int k = 1; k <= RECONFIG_SETTLE; k++) begin
    longint settle_bits, settle_errors;
    window(boundary + k, 1, settle_bits, settle_errors);
    $display("[%0d] %s change: BER ratio %.3f in output superframe %0d after the boundary", cycle,
             kind, ber_of(settle_errors, settle_bits) / ber_steady, k);
  end
  if (ratio > RECONFIG_RATIO_LIMIT)
    reconfig_fail($sformatf("%s change: BER ratio %.3f above %.1f", kind, ratio,
                            RECONFIG_RATIO_LIMIT));
endtask

// Format change, the transmitter switching at the same superframe. A judged change can also
// step the noise level and carry a slip at the boundary.
task automatic change_format(input int new_format, input int steady, input bit judged);
  int target, slips_before, slips_after;
  longint first_block, sent_sf, slip_symbol;
  int old_format = active_format;
  $display("[%0d] %s format change from %0d to %0d", cycle, judged ? "judged" : "preparing",
           old_format, new_format);
  apb_write(tb_reg("CFG_MODE"), mode_word(new_format, active_a, active_bank));
  apb_read(tb_reg("MON_SLIP"), slips_before);
  pair_next_superframe(new_format, target, first_block, sent_sf);
  switch_sent_sf.push_back(sent_sf);
  switch_sent_format.push_back(new_format);
  $display("[%0d] transmitter switches at sent superframe %0d (ADC block %0d)", cycle, sent_sf,
           first_block);

  // Step the noise level with the first block of the new format
  if (judged && switch_esn0_step) begin
    channel_set(channel, "esn0_step_block", real'(first_block));
    channel_set(channel, "esn0_step_db", switch_esn0_db);
    $display("[%0d] Es/N0 moves to %.1f dB from ADC block %0d", cycle, switch_esn0_db,
             first_block);
  end

  // Schedule the slip inside the first superframe of the new format
  if (judged && switch_slip) begin
    slip_symbol = sent_sf * SF_LEN + SWITCH_SLIP_PILOT * 32 + SWITCH_SLIP_LANE - sf_offset;
    channel_set(channel, "slip_at", real'(slip_symbol));
    channel_set(channel, "slip_pols", 1.0);
    channel_set(channel, "slip_turn", 1.0);
    if (tb_ber_skip(ber, sent_sf, 1, SWITCH_SLIP_PILOT * 32 + SWITCH_SLIP_LANE - SWITCH_SLIP_ISI,
                    SWITCH_SLIP_PILOT * 32 + 31) != 0)
      finish(1'b0, "skip list of the bit counter full");
    $display("[%0d] one-quadrant step on X at symbol %0d (pilot period %0d, lane %0d of sent superframe %0d)",
             cycle, slip_symbol, SWITCH_SLIP_PILOT, SWITCH_SLIP_LANE, sent_sf);
  end

  arm_commit(target);
  active_format = new_format;
  judge_change("format", old_format, new_format, steady, judged);

  // Count the corrections made while the change was judged
  apb_read(tb_reg("MON_SLIP"), slips_after);
  $display("[%0d] MON_SLIP grew by %0d across the change", cycle, slips_after - slips_before);
  if (judged && switch_slip && slips_after - slips_before != 1)
    reconfig_fail($sformatf("format change with a slip: MON_SLIP grew by %0d, one step sent",
                            slips_after - slips_before));
endtask

// Covariance window change. Every sub-block window near the boundary holds sums of both
// epochs, so the old sums are mid-window at the commit.
task automatic change_window(input int a_code, input int steady);
  int sf;
  $display("[%0d] window change from A = %0d to A = %0d", cycle, 32 * (active_a + 1),
           32 * (a_code + 1));
  apb_write(tb_reg("CFG_MODE"), mode_word(active_format, a_code, active_bank));
  apb_read(tb_reg("SF_COUNT"), sf);
  arm_commit(sf + 2);
  active_a = a_code;
  judge_change("window", active_format, active_format, steady, 1'b1);
endtask

// Write a bank into the inactive slot with the linear phase that keeps the group delay at the
// offset measured by the frequency unit
task automatic write_bank(input int bank, input real cd_old, input real cd_new,
                          input real delay_old, output real delay_new);
  int coef[NFFT];
  int status, word;
  real offset_hz;

  apb_read(tb_reg("COMMIT_STATUS"), status);
  if ((status & COMMIT_CD_WRITABLE) == 0) finish(1'b0, "dispersion banks not writable");

  // Frequency word F in 2^-24 turn per symbol, read from FRQ_EST two words below FRM_STATUS
  apb_read(tb_reg("FRM_STATUS") - 8, word);
  offset_hz = real'(word) / 16777216.0 * P * 480.0e6;
  delay_new = msl_channel_cd_delay_dpi(P, delay_old, cd_old, cd_new, WAVELENGTH_NM, offset_hz);
  $display("[%0d] writing bank %0d for %.1f ps/nm at a measured offset of %.3f GHz, delay %.4f samples (%.4f before)",
           cycle, bank, cd_new, offset_hz / 1.0e9, delay_new, delay_old);

  msl_channel_cd_bank_dpi(P, cd_new, WAVELENGTH_NM, delay_new, coef);
  apb_write(tb_reg("CD_ADDR"), (bank << 16) | 0);
  for (int k = 0; k < NFFT; k++) apb_write(tb_reg("CD_DATA"), coef[k]);
endtask

// Dispersion bank change, optionally with a saturation burst across the swap
task automatic change_bank(input real cd_old, input real cd_new, input real delay_old,
                           output real delay_new, input int steady, input real burst_gain);
  int target, new_bank, sf;
  longint first_block, sent_sf;
  int sat_before[4], sat_after[4];
  new_bank = 1 - active_bank;
  write_bank(new_bank, cd_old, cd_new, delay_old, delay_new);
  apb_write(tb_reg("CFG_MODE"), mode_word(active_format, active_a, new_bank));

  if (burst_gain > 1.0) begin
    for (int k = 0; k < 4; k++) apb_read(tb_reg("MON_DROP") - 16 + 4 * k, sat_before[k]);
    pair_next_superframe(-1, target, first_block, sent_sf);

    // Saturate the eight ADC blocks around the one that starts the named superframe
    channel_set(channel, "burst_block", real'(first_block - 4));
    channel_set(channel, "burst_blocks", 8.0);
    channel_set(channel, "burst_gain", burst_gain);
    $display("[%0d] ADC gain raised %.1f times on blocks %0d to %0d", cycle, burst_gain,
             first_block - 4, first_block + 3);
  end else begin
    apb_read(tb_reg("SF_COUNT"), sf);
    target = sf + 2;
  end
  arm_commit(target);
  active_bank = new_bank;
  judge_change(burst_gain > 1.0 ? "bank swap with saturation" : "bank", active_format,
               active_format, steady, burst_gain <= 1.0);

  if (burst_gain > 1.0) begin
    int saturated = 0;
    for (int k = 0; k < 4; k++) begin
      apb_read(tb_reg("MON_DROP") - 16 + 4 * k, sat_after[k]);
      saturated += sat_after[k] - sat_before[k];
    end
    $display("[%0d] %0d lane blocks counted as saturated", cycle, saturated);
    if (saturated == 0) reconfig_fail("saturation burst not counted");
  end
endtask

// Arm a format change and cancel it, then see that nothing changes
task automatic check_cancel(input int other_format, input int steady);
  int sf, status, value, boundaries_before, last;
  bit err;
  apb_write(tb_reg("IRQ_STATUS"), IRQ_COMMIT_CANCELLED);
  apb_write(tb_reg("CFG_MODE"), mode_word(other_format, active_a, active_bank));
  apb_read(tb_reg("SF_COUNT"), sf);
  arm_commit(sf + 3);
  boundaries_before = boundaries.size();
  last = out_sf;

  $display("[%0d] cancelling the commit for superframe %0d", cycle, sf + 3);
  apb_transfer(1'b1, tb_reg("CMD"), tb_reg("CMD_CANCEL"), 4'hf, value, err);
  if (err) reconfig_fail("CANCEL of a pending commit refused");
  apb_read(tb_reg("COMMIT_STATUS"), status);
  if ((status & COMMIT_BUSY) != 0) reconfig_fail($sformatf("commit still busy after CANCEL (status %h)", status));
  apb_read(tb_reg("IRQ_STATUS"), status);
  if ((status & IRQ_COMMIT_CANCELLED) != 0) reconfig_fail("CANCEL set COMMIT_CANCELLED");
  apb_read(tb_reg("CFG_MODE") + tb_reg("STG_OFFSET"), value);
  if ((value & 'h1ff) != mode_word(active_format, active_a, active_bank))
    reconfig_fail($sformatf("staging set changed by a cancelled commit (%h)", value));

  // Wait past the cancelled boundary and its travel
  wait_out_sf(last + 3 + RECONFIG_SETTLE + steady);
  if (boundaries.size() != boundaries_before) reconfig_fail("a cancelled commit reached the output");
  for (int k = last + 1; k <= last + 3 + RECONFIG_SETTLE + steady; k++)
    if (sf_formats.exists(k) && sf_formats[k] != (1 << active_format))
      reconfig_fail($sformatf("format %b after a cancelled commit", sf_formats[k]));
  check_locked("after the cancel");

  // Check that shadows are writable again
  apb_transfer(1'b1, tb_reg("CFG_MODE"), mode_word(active_format, active_a, active_bank), 4'hf,
               value, err);
  if (err) reconfig_fail("shadow write refused after the cancel");
  $display("[%0d] cancel checked", cycle);
endtask

// Apply-now after the first lock is refused and changes nothing
task automatic check_apply_now(input int other_format);
  int status, value, boundaries_before, last;
  bit err;
  apb_write(tb_reg("CFG_MODE"), mode_word(other_format, active_a, active_bank));
  boundaries_before = boundaries.size();
  last = out_sf;
  $display("[%0d] APPLY_NOW while locked", cycle);
  apb_transfer(1'b1, tb_reg("CMD"), tb_reg("CMD_APPLY_NOW"), 4'hf, value, err);
  if (!err) reconfig_fail("APPLY_NOW accepted after the first lock");
  apb_read(tb_reg("COMMIT_STATUS"), status);
  if ((status & COMMIT_BUSY) != 0) reconfig_fail($sformatf("refused APPLY_NOW left the commit busy (status %h)", status));

  wait_out_sf(last + 3);
  if (boundaries.size() != boundaries_before) reconfig_fail("a refused APPLY_NOW reached the output");
  for (int k = last + 1; k <= last + 3; k++)
    if (sf_formats.exists(k) && sf_formats[k] != (1 << active_format))
      reconfig_fail($sformatf("format %b after a refused APPLY_NOW", sf_formats[k]));
  apb_write(tb_reg("CFG_MODE"), mode_word(active_format, active_a, active_bank));
  $display("[%0d] apply-now checked", cycle);
endtask

// Changes named in +change, one after another on a locked receiver
task automatic run_reconfig();
  string  changes, name, to_name, start_name, reason;
  string  steps[$];
  int     format, to_format, start_format, a_code, steady, lock_loss_before, lock_loss_after;
  int     status, probe_total, slip_value;
  real    esn0_db, esn0_from, cfo_hz, residual, cd_channel, cd_bank, delay, delay_new, burst_gain;
  longint unmatched, slot_errors, skipped;

  // Read the run settings
  if (!$value$plusargs("change=%s", changes)) changes = "format,window,bank,cancel,apply_now,burst";
  if (!$value$plusargs("format=%s", name)) name = "qpsk";
  if (!$value$plusargs("to=%s", to_name)) to_name = "qam16";
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 16.0;
  if (!$value$plusargs("cfo=%f", cfo_hz)) cfo_hz = 0.0;
  if (!$value$plusargs("a_to=%d", a_code)) a_code = 7;
  if (!$value$plusargs("steady=%d", steady)) steady = 8;
  if (!$value$plusargs("residual=%f", residual)) residual = 4.0;
  if (!$value$plusargs("burst_gain=%f", burst_gain)) burst_gain = 4.0;
  if (!$value$plusargs("start=%s", start_name)) start_name = name;
  if (!$value$plusargs("slip=%d", slip_value)) slip_value = 0;
  switch_slip = slip_value != 0;

  // The run starts at the Es/N0 of +esn0_from when given and moves to +esn0 with the first
  // judged format change
  switch_esn0_db = esn0_db;
  if ($value$plusargs("esn0_from=%f", esn0_from)) begin
    switch_esn0_step = 1'b1;
    esn0_db = esn0_from;
  end
  format = format_code(name);
  to_format = format_code(to_name);
  start_format = format_code(start_name);
  if (format < 0 || to_format < 0 || start_format < 0)
    finish(1'b0, {"unknown format ", name, ", ", to_name, " or ", start_name});
  if (!FMT_SUPPORT[format] || !FMT_SUPPORT[to_format] || !FMT_SUPPORT[start_format])
    finish(1'b0, "format not supported by this build");
  begin
    int start = 0;
    for (int k = 0; k <= changes.len(); k++) begin
      if (k == changes.len() || changes[k] == ",") begin
        steps.push_back(changes.substr(start, k - 1));
        start = k + 1;
      end
    end
  end

  // Set a dispersion of half the span, bank 0 over-compensating by the residual
  cd_channel = cd_for_span(S / 2.0);
  cd_bank = cd_for_span(S / 2.0 + residual);
  delay = S / 2.0;
  $display("[%0d] %s, Es/N0 %.1f dB, offset %.3f GHz, dispersion %.1f ps/nm, bank 0 for %.1f ps/nm (residual %.3f samples), changes %s",
           cycle, name, esn0_db, cfo_hz / 1.0e9, cd_channel, cd_bank, residual, changes);

  // Set up the acceptance channel with offset and dispersion
  acceptance_channel(channel, start_format, esn0_db);
  channel_set(channel, "cfo_hz", cfo_hz);
  channel_set(channel, "cd_ps_nm", cd_channel);

  // Cold start
  channel_on = 1'b1;
  reset_all();
  program_receiver(start_format, cd_bank, delay);
  wait_lock(RECONFIG_LOCK_LIMIT);
  active_format = start_format;
  initial_format = start_format;
  active_a = 2;
  active_bank = 0;
  apb_read(tb_reg("MON_LOCK_LOSS"), lock_loss_before);
  apb_write(tb_reg("IRQ_STATUS"), IRQ_LOCK_LOST);

  // Let the equalizer settle, then take steady state of the first setting
  reconfig_on = 1'b1;
  wait_out_sf(steady + RECONFIG_SETTLE);
  $display("[%0d] %0d output superframes after lock", cycle, out_sf + 1);

  // Reach the first format of the run through an unjudged change
  if (start_format != format) change_format(format, steady, 1'b0);

  foreach (steps[i]) begin
    case (steps[i])
      "format": change_format(to_format, steady, 1'b1);
      "window": change_window(a_code, steady);
      "bank": begin
        change_bank(cd_bank, cd_channel, delay, delay_new, steady, 1.0);
        cd_bank = cd_channel;
        delay   = delay_new;
      end
      "burst": begin
        change_bank(cd_bank, cd_channel, delay, delay_new, steady, burst_gain);
        cd_bank = cd_channel;
        delay   = delay_new;
      end
      "cancel": check_cancel(active_format == 0 ? 1 : 0, steady);
      "apply_now": check_apply_now(active_format == 0 ? 1 : 0);
      default: finish(1'b0, {"unknown change ", steps[i]});
    endcase
  end

  // Check that lock was kept through every change
  apb_read(tb_reg("MON_LOCK_LOSS"), lock_loss_after);
  apb_read(tb_reg("IRQ_STATUS"), status);
  if (lock_loss_after != lock_loss_before || (status & IRQ_LOCK_LOST) != 0)
    reconfig_fail($sformatf("%0d losses of lock during the changes", lock_loss_after - lock_loss_before));
  check_locked("at the end");

  // Report
  probe_total = 0;
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  unmatched = tb_ber_value(ber, "unmatched");
  slot_errors = tb_ber_value(ber, "slot_errors");
  skipped = tb_ber_value(ber, "skipped");
  $display("[%0d] %0d beats, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches, %0d blocks matching no sent superframe",
           cycle, beats, mismatches, apb_mismatches, probe_total, unmatched);
  $display("[%0d] %0d beats with a format other than that of their sent superframe, %0d beats with a filled unused LLR slot, %0d payload symbols left out next to the slip",
           cycle, format_beat_errors, slot_errors, skipped);
  foreach (ratio_lines[i]) $display("[%0d] BER ratio %s", cycle, ratio_lines[i]);

  // Judge
  reason = "";
  if (mismatches != 0) reason = $sformatf("%0d LLR stream mismatches against the model", mismatches);
  else if (apb_mismatches != 0) reason = $sformatf("%0d APB mismatches against the model", apb_mismatches);
  else if (probe_total != 0) reason = $sformatf("%0d unit boundary mismatches against the model", probe_total);
  else if (apb_errors != 0) reason = $sformatf("%0d APB transfers refused", apb_errors);
  else if (unmatched != 0) reason = $sformatf("%0d blocks match no sent superframe", unmatched);
  else if (format_beat_errors != 0)
    reason = $sformatf("%0d beats carry a format other than that of their sent superframe", format_beat_errors);
  else if (slot_errors != 0) reason = $sformatf("%0d beats fill an LLR slot their format does not use", slot_errors);
  else if (missing_blocks != 0 || bubbles != 0)
    reason = $sformatf("%0d blocks missing and %0d bubbles in the stream", missing_blocks, bubbles);
  else if (input_stalls != 0) reason = $sformatf("%0d cycles without ADC samples", input_stalls);
  else if (reconfig_failures != 0) reason = reconfig_reason;
  finish(reason == "", reason);
endtask
