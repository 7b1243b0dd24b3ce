// Top-level test flows

localparam int LOCKED_STEP = 9;

// ADC-to-LLR latency L of the interface specification, counted from the ADC block that holds
// the last symbol of an output block once the ingest, NCO and bank delays have moved it
localparam int SPEC_LATENCY = P == 128 ? 188 : 185;
int spec_latency = SPEC_LATENCY;

// Common skew of every lane in samples. The ingest delays each lane by its skew plus one fixed
// sample.
localparam int ING_SKEW = 5;

// Sample delay ahead of the equalizer that the latency count uses
bit latency_follows_nco = 1'b0;
int latency_bank_delay = 0;
int latency_delay = ING_SKEW + 1;

longint missing_blocks = 0;
longint bubbles = 0;

// Hold both resets, then release them together
task automatic reset_all();
  rst_n <= 1'b0;
  apb_rst_n <= 1'b0;
  repeat (6) @(posedge clk);
  compare_on = 1'b1;
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  apb_rst_n <= 1'b1;
  repeat (8) @(posedge clk);
endtask

// Flat dispersion bank, gains, labels and short sequencer steps, then apply and start
task automatic program_receiver(input int format, input real bank_cd = 0.0,
                                input real bank_delay = 0.0, input int frq_kc = 6);
  int coef[NFFT];
  int value;
  int timing_dwell;
  int frq_dwell;

  // Identify the block
  apb_read(tb_reg("ID"), value);
  if (value != tb_reg("ID_VALUE")) begin
    apb_errors++;
    $display("[%0d] ID reads %h", cycle, value);
  end

  // Dispersion bank 0, flat unless a dispersion is given
  $display("[%0d] writing dispersion bank 0", cycle);
  msl_channel_cd_bank_dpi(P, bank_cd, 1550.0, bank_delay, coef);
  apb_write(tb_reg("CD_ADDR"), 0);
  for (int k = 0; k < NFFT; k++) apb_write(tb_reg("CD_DATA"), coef[k]);

  // Shadow settings
  $display("[%0d] writing settings", cycle);
  for (int k = 0; k < 20; k++)
    apb_write(tb_reg("CFG_LABEL0") + 4 * k, msl_channel_label_word(channel, k));
  apb_write(tb_reg("CFG_MODE"), format | (2 << 4));
  apb_write(tb_reg("CFG_ING"), 8 | (8 << 8));

  // Five samples of common skew keep the ingest delay even, so the symbol centres land on
  // even lanes where the Godard detector has its stable zero
  for (int k = 0; k < 4; k++) apb_write(tb_reg("CFG_SKEW0") + 4 * k, ING_SKEW * 64);
  latency_bank_delay = int'(bank_delay);
  latency_delay = ING_SKEW + 1 + latency_bank_delay;
  latency_follows_nco = 1'b1;
  tb_ber_delay(ber, latency_delay);
  apb_write(tb_reg("CFG_TIM"), 2 | (0 << 8));
  apb_write(tb_reg("CFG_EQ"), 7 | (9 << 8) | (8 << 16));
  apb_write(tb_reg("CFG_FRQ"), frq_kc | (1 << 8) | (3 << 16));
  apb_write(tb_reg("CFG_DMP_SCALE"), 16 | (16 << 8) | (16 << 16) | (16 << 24));
  apb_write(tb_reg("FRM_LOSS"), 4);

  // Dwell in bits 15:0 and timeout in bits 31:16, in cycles
  timing_dwell = P == 128 ? 6000 : (P == 64 ? 3000 : 1000);
  apb_write(tb_reg("SEQ_STEP1") + 0, 4 | (2000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 4, timing_dwell | ((2 * timing_dwell) << 16));
  apb_write(tb_reg("SEQ_STEP1") + 8, 4000 | (8000 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 12, 1000 | (4000 << 16));
  frq_dwell = 3 * (1 << (frq_kc < 10 ? frq_kc : 10)) + 200;
  if (frq_dwell < 1000) frq_dwell = 1000;
  apb_write(tb_reg("SEQ_STEP1") + 16, frq_dwell | ((frq_dwell + 3000) << 16));
  apb_write(tb_reg("SEQ_STEP1") + 20, 0 | ((5 * BLOCKS_PER_SF + 400) << 16));
  apb_write(tb_reg("SEQ_STEP1") + 24, 0 | (200 << 16));
  apb_write(tb_reg("SEQ_STEP1") + 28, 0 | ((4 * BLOCKS_PER_SF + 400) << 16));

  // Apply the settings and start the cold-start sequence
  apb_write(tb_reg("CMD"), tb_reg("CMD_APPLY_NOW"));
  repeat (4) @(posedge clk);

  // Unit data of the first blocks after reset depends on unspecified flops (overlap-save and
  // equalizer history), so unit boundaries are compared once that history has left every unit.
  // Nothing adapts before START, so the chain and the RTL agree from here on.
  probe_on = 1'b1;
  history_unknown = 1'b0;
  apb_write(tb_reg("CMD"), tb_reg("CMD_START"));
  $display("[%0d] sequencer started", cycle);
endtask

// Wait for the locked step and the first LLR beat
task automatic wait_lock(input longint limit);
  int status;
  int last_step = -1;
  longint start = cycle;
  status = 0;
  while ((status & 'hf) != LOCKED_STEP) begin
    if (cycle - start > limit) finish(1'b0, $sformatf("no lock within %0d cycles", limit));
    repeat (64) @(posedge clk);
    apb_read(tb_reg("SEQ_STATUS"), status);
    if ((status & 'hf) != last_step) $display("[%0d] sequencer step %0d", cycle, status & 'hf);
    last_step = status & 'hf;
  end
  while (!m_axis_tvalid) begin
    if (cycle - start > limit) finish(1'b0, "locked but no LLR beat");
    @(posedge clk);
  end
  $display("[%0d] locked, first LLR beat", cycle);
endtask

// Take the model's NCO delay into the latency count whenever the LLR stream starts. The
// alignment step has set it by then, and it holds for the whole stream on a channel without
// clock drift. Sample on the falling edge so that the first beat of the stream is counted
// with it.
always @(negedge clk) begin
  static bit was_valid = 1'b0;
  if (latency_follows_nco && compare_on && m_axis_tvalid && !was_valid) begin
    latency_delay = ING_SKEW + 1 + latency_bank_delay + model_nco_delay();
    tb_ber_delay(ber, latency_delay);
    $display("[%0d] latency counted through a delay of %0d samples (ingest, NCO and bank)",
             cycle, latency_delay);
  end
  was_valid = m_axis_tvalid;
end

// Count missing blocks and bubbles in the accepted stream
always @(posedge clk) begin
  static int last = -1;
  static bit was_valid = 1'b0;
  if (compare_on && m_axis_tvalid && m_axis_tready) begin
    int bidx;
    bidx = int'(m_axis_tuser[TUSER_BIDX_LSB+:W_BIDX]);
    if (last >= 0) missing_blocks += (bidx - last - 1 + BLOCKS_PER_SF) % BLOCKS_PER_SF;
    last = bidx;
  end
  if (compare_on && was_valid && !m_axis_tvalid && rst_n) bubbles++;
  was_valid = m_axis_tvalid;
end

// Run superframes of checked beats and judge everything seen so far
task automatic check_traffic(input int count, output string reason);
  longint target = beats_checked + longint'(count) * BLOCKS_PER_SF;
  longint bits, errors, unmatched, blocks, held, held_min;
  longint latency_min, latency_max, first_min, first_max;
  int probe_total = 0;
  while (beats_checked < target) @(posedge clk);
  bits = tb_ber_value(ber, "bits");
  errors = tb_ber_value(ber, "errors");
  unmatched = tb_ber_value(ber, "unmatched");
  blocks = tb_ber_value(ber, "latency_count");
  latency_min = tb_ber_value(ber, "latency_min");
  latency_max = tb_ber_value(ber, "latency_max");
  first_min = tb_ber_value(ber, "first_min");
  first_max = tb_ber_value(ber, "first_max");
  held = tb_ber_value(ber, "held_count");
  held_min = tb_ber_value(ber, "held_min");
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  $display("[%0d] %0d beats, %0d payload bits, %0d bit errors, %0d blocks matching no sent superframe, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches",
           cycle, beats, bits, errors, unmatched, mismatches, apb_mismatches, probe_total);
  $display("[%0d] ADC-to-LLR latency over %0d blocks: %0d to %0d cycles (specified %0d) from the ADC block of the last symbol after a delay of %0d samples, %0d to %0d from the ADC block of the first symbol",
           cycle, blocks, latency_min, latency_max, spec_latency, latency_delay, first_min,
           first_max);
  if (held != 0)
    $display("[%0d] %0d held beats, the earliest leaving %0d cycles after its last symbol", cycle,
             held, held_min);

  reason = "";
  if (mismatches != 0) reason = $sformatf("%0d LLR stream mismatches against the model", mismatches);
  else if (apb_mismatches != 0) reason = $sformatf("%0d APB mismatches against the model", apb_mismatches);
  else if (probe_total != 0) reason = $sformatf("%0d unit boundary mismatches against the model", probe_total);
  else if (apb_errors != 0) reason = $sformatf("%0d APB transfers refused", apb_errors);
  else if (unmatched != 0) reason = $sformatf("%0d blocks match no sent superframe", unmatched);
  else if (bits == 0) reason = "no payload bits checked";
  else if (errors != 0) reason = $sformatf("%0d bit errors in %0d bits", errors, bits);
  else if (blocks == 0) reason = "latency not measured";
  else if (latency_min != latency_max || first_min != first_max)
    reason = $sformatf("latency varies from %0d to %0d cycles (first symbol %0d to %0d)",
                       latency_min, latency_max, first_min, first_max);
  else if (latency_max > 600) reason = $sformatf("latency %0d cycles above 600", latency_max);
  else if (latency_min != spec_latency)
    reason = $sformatf("latency %0d cycles, specified %0d", latency_min, spec_latency);
  else if (held != 0 && held_min <= spec_latency)
    reason = $sformatf("held beat left %0d cycles after its last symbol", held_min);
  else if (held_violations != 0) reason = "held beat changed";
  else if (gap_errors != 0) reason = "gap flag wrong";
  else if (input_stalls != 0) reason = $sformatf("%0d cycles without ADC samples", input_stalls);
endtask

task automatic start_traffic();
  channel_on = 1'b1;
  reset_all();
  program_receiver(0);
  wait_lock(400000);
endtask

// QPSK end to end on a clean channel
task automatic run_e2e();
  string reason;
  start_traffic();
  check_traffic(superframes, reason);
  if (reason == "" && (missing_blocks != 0 || bubbles != 0))
    reason = $sformatf("%0d blocks missing and %0d bubbles in the stream", missing_blocks, bubbles);
  finish(reason == "", reason);
endtask

// Core reset alone in mid-traffic, with an access in the first cycle after release
task automatic phase_reset_core(output string reason);
  int value;
  bit err;
  $display("[%0d] core reset", cycle);
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  apb_transfer(1'b0, tb_reg("ID"), 0, 4'h0, value, err);
  $display("[%0d] read in the first cycle after release: data %h, error %0d", cycle, value, err);
  reason = "";
  if (!err || value != 0) begin
    reason = "access during the core reset release did not end with PSLVERR and zero data";
    return;
  end
  repeat (8) @(posedge clk);
  apb_transfer(1'b0, tb_reg("ID"), 0, 4'h0, value, err);
  if (err || value != tb_reg("ID_VALUE")) reason = "core registers not served after the reset";
  else if (m_axis_tvalid) reason = "LLR output valid after a core reset";
  if (reason != "") return;

  // Relock from scratch and check the stream again
  missing_blocks = 0;
  tb_ber_restart(ber);
  program_receiver(0);
  wait_lock(400000);
  check_traffic(superframes, reason);
endtask

// Bus reset alone with a commit pending, with an access in the first cycle after release
task automatic phase_reset_bus(output string reason);
  int value, sf, status, scale;
  bit err;
  longint missing_before = missing_blocks;

  // Clear the done flag of the programming commit, then arm one that changes the QPSK LLR scale
  apb_write(tb_reg("IRQ_STATUS"), tb_reg("IRQ_COMMIT_DONE"));
  scale = 24 | (16 << 8) | (16 << 16) | (16 << 24);
  apb_write(tb_reg("CFG_DMP_SCALE"), scale);
  apb_read(tb_reg("SF_COUNT"), sf);
  apb_write(tb_reg("COMMIT_SF"), sf + 3);
  apb_read(tb_reg("COMMIT_STATUS"), status);
  reason = "";
  if ((status & tb_reg("COMMIT_STATUS_PENDING")) == 0) begin
    reason = "commit not pending after the arm";
    return;
  end

  $display("[%0d] bus reset with the commit for superframe %0d pending", cycle, sf + 3);
  apb_rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  apb_rst_n <= 1'b1;
  apb_transfer(1'b0, tb_reg("COMMIT_STATUS"), 0, 4'h0, status, err);
  $display("[%0d] read in the first cycle after release: status %h, error %0d", cycle, status, err);
  if (err) reason = "access after the bus reset ended with PSLVERR";
  else if ((status & (tb_reg("COMMIT_STATUS_PENDING") | tb_reg("COMMIT_STATUS_STAGED"))) == 0)
    reason = "pending commit lost in the bus reset";
  if (reason != "") return;

  // Wait for the commit, then check both copies hold the new scale
  do begin
    repeat (32) @(posedge clk);
    apb_read(tb_reg("IRQ_STATUS"), status);
  end while ((status & tb_reg("IRQ_COMMIT_DONE")) == 0);
  apb_read(tb_reg("CFG_DMP_SCALE"), value);
  if (value != scale) begin
    reason = "shadow setting changed by the bus reset";
    return;
  end
  apb_read(tb_reg("CFG_DMP_SCALE") + tb_reg("STG_OFFSET"), value);
  if (value != scale) begin
    reason = "staged setting differs from the armed one";
    return;
  end
  check_traffic(superframes, reason);
  if (reason == "" && missing_blocks != missing_before) reason = "blocks missing across the bus reset";
endtask

// TREADY low for one cycle, for a burst, and at TLAST
task automatic phase_backpressure(output string reason);
  int dropped, dropped_before;
  longint drops, missing, gaps;
  longint drops_before = drops_seen;
  longint missing_before = missing_blocks;
  longint gaps_before = gaps_seen;
  int stall_cycles = 0;

  // Take the drop counter as found, because an earlier phase may leave it nonzero
  apb_read(tb_reg("MON_DROP"), dropped_before);

  $display("[%0d] TREADY low for one cycle", cycle);
  stall_left = 1;
  stall_cycles += 1;
  repeat (40) @(posedge clk);
  $display("[%0d] TREADY low for a burst of 7 cycles", cycle);
  stall_left = 7;
  stall_cycles += 7;
  repeat (60) @(posedge clk);
  $display("[%0d] TREADY low at TLAST", cycle);
  stall_at_last = 1'b1;
  stall_cycles += 1;
  repeat (BLOCKS_PER_SF + 40) @(posedge clk);

  apb_read(tb_reg("MON_DROP"), dropped);
  dropped -= dropped_before;
  drops = drops_seen - drops_before;
  missing = missing_blocks - missing_before;
  gaps = gaps_seen - gaps_before;
  $display("[%0d] drops: %0d pulses, %0d counted, %0d blocks missing, %0d gap flags, %0d stall cycles",
           cycle, drops, dropped, missing, gaps, stall_cycles);
  check_traffic(1, reason);
  if (reason == "" && drops != stall_cycles)
    reason = $sformatf("%0d drops for %0d stall cycles", drops, stall_cycles);
  if (reason == "" && dropped != drops)
    reason = $sformatf("MON_DROP reads %0d, %0d drops seen", dropped, drops);
  if (reason == "" && missing != drops)
    reason = $sformatf("%0d blocks missing, %0d drops", missing, drops);
  if (reason == "" && gaps != 3) reason = $sformatf("%0d gap flags for 3 stalls", gaps);
endtask

// A comma in the test name makes it a list of phases
function automatic bit is_phase_list(input string names);
  for (int k = 0; k < names.len(); k++) if (names[k] == ",") return 1'b1;
  return 1'b0;
endfunction

// Lock once, then run the named phases in order on the same stream
task automatic run_phases(input string names);
  string reason;
  string name;
  int first = 0;
  start_traffic();
  check_traffic(1, reason);
  if (reason != "") finish(1'b0, reason);

  for (int k = 0; k <= names.len(); k++) begin
    if (k < names.len() && names[k] != ",") continue;
    name = names.substr(first, k - 1);
    first = k + 1;
    $display("[%0d] phase %s", cycle, name);
    case (name)
      "reset_core": phase_reset_core(reason);
      "reset_bus": phase_reset_bus(reason);
      "backpressure": phase_backpressure(reason);
      default: reason = {"unknown phase ", name};
    endcase
    if (reason != "") finish(1'b0, {name, ": ", reason});
    $display("[%0d] phase %s passed", cycle, name);
  end
  finish(1'b1, "");
endtask
