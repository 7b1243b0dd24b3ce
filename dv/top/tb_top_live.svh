// Signal live through reset and programming

localparam int LIVE_DWELL = 20;
localparam int LIVE_FRQ_DWELL = 968;
localparam int LIVE_TIMEOUT = 'hFFFF;
localparam int LIVE_CFG_ING = 'h0000_0804;
localparam int LIVE_CFG_TIM = 'h0000_0C06;
localparam int LIVE_CFG_EQ = 'h0008_0808;
localparam int LIVE_FRQ_KP = 1;
localparam int LIVE_FRQ_KI = 3;
localparam int LIVE_LLR_SCALE = 8;
localparam int LIVE_A_CODE = 2;
localparam int LIVE_JUDGED_SUPERFRAMES = 2;
localparam real LIVE_PHASE_SPREAD_DEG = 7.0;

// Outer level of the unshaped channel in ADC codes, before the carrier phase. The 16QAM points
// sit at +-32 and +-96 codes and the QPSK points at +-96.
localparam real LIVE_UNSHAPED_PEAK = 96.0;

// Sink that takes TREADY low one cycle in eight
bit     live_throttle = 1'b0;

// Random stream of the draws, kept apart from the simulator's own
longint live_random_state = 0;

// Reset release of the current draw and the APPLY_NOW access after it
longint live_release = -1;
longint live_apply = -1;

// Summary line of every draw
string  live_rows[$];

always @(negedge clk) if (live_throttle && cycle % 8 == 0) stall_left = 1;

// Cycles with the outputs and with the unit boundaries compared against the model
longint live_output_cycles = 0;
longint live_probe_cycles = 0;

always @(posedge clk) begin
  if (compare_on && model != null) live_output_cycles++;
  if (compare_on && model != null && use_probes && probe_on && !history_unknown) live_probe_cycles++;
end

// Model disagreements of every kind so far
function automatic longint live_disagreements();
  longint total = longint'(mismatches) + longint'(apb_mismatches);
  for (int f = 0; f < FIELDS; f++) total += longint'(probe_count[f]);
  return total;
endfunction

// Counts at the reset release of the current draw
longint live_outputs_mark, live_probes_mark, live_disagreements_mark;

// Note the release of a draw's reset, taken on the falling edge ahead of the first cycle out of it
task automatic live_mark_release();
  live_release = cycle + 1;
  live_outputs_mark = live_output_cycles;
  live_probes_mark = live_probe_cycles;
  live_disagreements_mark = live_disagreements();
endtask

// Take both resets low on a falling edge
task automatic live_hold_resets();
  @(negedge clk);
  rst_n = 1'b0;
  apb_rst_n = 1'b0;
endtask

// Release both resets 6 cycles later and mark the release
task automatic live_release_resets();
  repeat (6) @(negedge clk);
  compare_on = 1'b1;
  rst_n = 1'b1;
  apb_rst_n = 1'b1;
  live_mark_release();
endtask

// Next number of the draw stream, uniform in 0 to range - 1
function automatic int live_random(input int range);
  live_random_state = live_random_state * 64'd6364136223846793005 + 64'd1442695040888963407;
  return int'((live_random_state >> 33) % longint'(range));
endfunction

// Carrier phase of one polarization, a quarter turn plus up to the spread either way
function automatic real live_phase();
  real quarter, offset_deg;
  quarter = real'(live_random(4));
  offset_deg = (real'(live_random(14001)) / 1000.0) - LIVE_PHASE_SPREAD_DEG;
  return quarter * 3.14159265358979 / 2.0 + offset_deg * 3.14159265358979 / 180.0;
endfunction

function automatic string live_format_name(input int format);
  if (format == 0) return "QPSK";
  return "16QAM";
endfunction

// Clean channel of one draw with its own seed, frame offset and carrier phases. With
// +unshaped the symbols sit alone on the even samples with the outer level at LIVE_UNSHAPED_PEAK.
task automatic live_channel(input int format, input int draw_seed, input int start_symbol);
  real phase_x, phase_y, gain;
  string shape;
  if (channel != null) msl_channel_free(channel);
  channel = msl_channel_new(P, draw_seed);
  if (channel == null) finish(1'b0, "channel generator unavailable");
  live_random_state = longint'(draw_seed);
  phase_x = live_phase();
  phase_y = live_phase();
  shape = "root-raised-cosine at the default loading";
  if ($test$plusargs("unshaped")) begin
    // Scale the outer coordinate of the unit-energy constellation, 1/sqrt(2) or 3/sqrt(10)
    gain = LIVE_UNSHAPED_PEAK * (format == 0 ? $sqrt(2.0) : $sqrt(10.0) / 3.0);
    channel_set(channel, "unshaped", 1.0);
    channel_set(channel, "adc_gain", gain);
    shape = $sformatf("unshaped at %.2f codes per unit amplitude", gain);
  end
  channel_set(channel, "start_symbol", real'(start_symbol));
  channel_set(channel, "format", real'(format));
  channel_set(channel, "x_carrier_phase", phase_x);
  channel_set(channel, "y_carrier_phase", phase_y);
  $display("[%0d] channel seed %0d: clean %s, %s, frame offset %0d symbols, carrier phase X %.2f and Y %.2f degrees",
           cycle, draw_seed, live_format_name(format), shape, start_symbol,
           phase_x * 180.0 / 3.14159265358979, phase_y * 180.0 / 3.14159265358979);
endtask

// Step gains and settings back to back, then apply, monitor interval and start. The frequency
// unit averages over more blocks while a dense format is acquired. With signal_at_apply the
// ADC ports stay invalid until the APPLY_NOW access.
task automatic live_program(input int format, input int frq_dwell, input bit signal_at_apply = 1'b0);
  int timing, equalizer, llr_scale, skew;
  if (!$value$plusargs("cfg_tim=%h", timing)) timing = LIVE_CFG_TIM;
  if (!$value$plusargs("cfg_eq=%h", equalizer)) equalizer = LIVE_CFG_EQ;
  if (!$value$plusargs("llr_scale=%d", llr_scale)) llr_scale = LIVE_LLR_SCALE;
  if (!$value$plusargs("skew=%d", skew)) skew = ING_SKEW;
  for (int n = 1; n <= 8; n++)
    apb_write(tb_reg("SEQ_STEP1") + 4 * (n - 1),
              (n == 5 ? frq_dwell : LIVE_DWELL) | (LIVE_TIMEOUT << 16));
  apb_write(tb_reg("CFG_ING"), LIVE_CFG_ING);

  // The common skew of program_receiver, which puts the symbol centres on even lanes
  for (int k = 0; k < 4; k++) apb_write(tb_reg("CFG_SKEW0") + 4 * k, skew * 64);
  apb_write(tb_reg("CFG_TIM"), timing);
  apb_write(tb_reg("CFG_EQ"), equalizer);
  apb_write(tb_reg("CFG_FRQ"), format_acquire_kc(format) | (LIVE_FRQ_KP << 8) | (LIVE_FRQ_KI << 16));
  apb_write(tb_reg("CFG_DMP_SCALE"), llr_scale * 32'h0101_0101);
  apb_write(tb_reg("CFG_MODE"), format | (LIVE_A_CODE << 4));
  for (int k = 0; k < 20; k++)
    apb_write(tb_reg("CFG_LABEL0") + 4 * k, msl_channel_label_word(channel, k));

  // Take the access cycle of the command, two cycles before its response
  apb_write(tb_reg("CMD"), tb_reg("CMD_APPLY_NOW"));
  live_apply = cycle - 2;
  if (signal_at_apply) channel_on = 1'b1;
  $display("[%0d] APPLY_NOW accessed %0d cycles after the reset release", cycle,
           live_apply - live_release);

  // Compare unit boundaries from here, as after any cold start
  repeat (4) @(posedge clk);
  probe_on = 1'b1;
  history_unknown = 1'b0;
  apb_write(tb_reg("MON_INTERVAL"), EVM_INTERVAL);
  apb_write(tb_reg("CMD"), tb_reg("CMD_START"));
  $display("[%0d] sequencer started", cycle);
endtask

// Wait for the first LLR beat after the release, printing the sequencer steps, and read the
// step that the beat came in
task automatic live_wait_lock(input longint limit, output longint lock_cycles, output int step);
  int status;
  int last_step = -1;
  lock_cycles = -1;
  step = -1;
  while (cycle - live_release <= limit) begin
    for (int k = 0; k < 64; k++) begin
      @(posedge clk);
      if (m_axis_tvalid) begin
        lock_cycles = cycle - live_release;
        apb_read(tb_reg("SEQ_STATUS"), status);
        step = status & 'hf;
        $display("[%0d] first LLR beat %0d cycles after the reset release, sequencer step %0d",
                 cycle, lock_cycles, step);
        return;
      end
    end
    apb_read(tb_reg("SEQ_STATUS"), status);
    if ((status & 'hf) != last_step) $display("[%0d] sequencer step %0d", cycle, status & 'hf);
    last_step = status & 'hf;
  end
endtask

// Score the superframes that follow half a superframe after lock
task automatic live_score(output longint bits, output longint errors, output longint unmatched,
                          output string reason);
  longint bits_before, errors_before, unmatched_before, beats_before, start;
  longint target = LIVE_JUDGED_SUPERFRAMES * BLOCKS_PER_SF;
  int settle;
  if (!$value$plusargs("settle=%d", settle)) settle = BLOCKS_PER_SF / 2;
  repeat (settle) @(posedge clk);
  tb_ber_restart(ber);
  bits_before = tb_ber_value(ber, "bits");
  errors_before = tb_ber_value(ber, "errors");
  unmatched_before = tb_ber_value(ber, "unmatched");
  beats_before = tb_ber_value(ber, "beats");
  start = cycle;
  reason = "";
  while (tb_ber_value(ber, "beats") - beats_before < target) begin
    @(posedge clk);
    if (cycle - start > 4 * target + 4 * BLOCKS_PER_SF) begin
      reason = $sformatf("only %0d beats scored in %0d cycles", tb_ber_value(ber, "beats") -
                         beats_before, cycle - start);
      break;
    end
  end
  bits = tb_ber_value(ber, "bits") - bits_before;
  errors = tb_ber_value(ber, "errors") - errors_before;
  unmatched = tb_ber_value(ber, "unmatched") - unmatched_before;
  if (reason != "") return;
  if (bits == 0) reason = "no payload bits scored";
  else if (unmatched != 0) reason = $sformatf("%0d blocks match no sent superframe", unmatched);
  else if (errors != 0)
    reason = $sformatf("%0d wrong payload bits in %0d (BER %.2e)", errors, bits,
                       real'(errors) / real'(bits));
endtask

// Lock and score one draw, recording its row and any failure
task automatic live_judge(input string what, input longint limit);
  longint lock_cycles, bits, errors, unmatched, disagreements, compared, probed;
  int step;
  string reason;
  live_wait_lock(limit, lock_cycles, step);
  bits = 0;
  errors = 0;
  if (lock_cycles < 0) reason = $sformatf("no LLR beat within %0d cycles of the reset release", limit);
  else if (step != LOCKED_STEP) reason = $sformatf("first LLR beat in sequencer step %0d", step);
  else live_score(bits, errors, unmatched, reason);

  // Hold the verdict to a draw that the model followed from its reset release to its end
  compared = live_output_cycles - live_outputs_mark;
  probed = live_probe_cycles - live_probes_mark;
  disagreements = live_disagreements() - live_disagreements_mark;
  if (reason == "" && disagreements != 0)
    reason = $sformatf("%0d disagreements with the model", disagreements);
  else if (reason == "" && (compared < cycle - live_release || probed == 0))
    reason = $sformatf("model compared in %0d cycles and unit boundaries in %0d of %0d", compared,
                       probed, cycle - live_release + 1);
  $display("[%0d] %s: lock after %0d cycles, %0d wrong payload bits in %0d (BER %.2e), outputs compared in %0d cycles and unit boundaries in %0d, %0d disagreements with the model",
           cycle, what, lock_cycles, errors, bits, bits > 0 ? real'(errors) / real'(bits) : 0.0,
           compared, probed, disagreements);
  live_rows.push_back($sformatf("%s | APPLY_NOW at %0d | lock %0d cycles | %0d of %0d bits wrong | %0d model disagreements | %s",
                                what, live_apply - live_release, lock_cycles, errors, bits,
                                disagreements, reason == "" ? "pass" : reason));
  expect_that(reason == "", {what, ": ", reason});
endtask

function automatic string live_commit_state(input int status);
  if ((status & tb_reg("COMMIT_STATUS_PENDING")) != 0) return "pending";
  if ((status & tb_reg("COMMIT_STATUS_STAGED")) != 0) return "staged";
  if ((status & tb_reg("COMMIT_STATUS_TRAVEL")) != 0) return "travelling";
  return "idle";
endfunction

// Print the draws and give the verdict
task automatic live_finish();
  string reason;
  foreach (live_rows[k]) $display("DRAW | %s", live_rows[k]);
  reason = flow_reason();
  finish(reason == "", reason);
endtask

// Cold start with the signal on the ADC ports from the cycle after the release of both resets,
// or with +held_off from the APPLY_NOW access
task automatic run_live_start();
  string format_name;
  int format, draws, frq_dwell;
  bit held_off;
  if (!$value$plusargs("format=%s", format_name)) format_name = "qam16";
  if (!$value$plusargs("draws=%d", draws)) draws = 4;
  if (!$value$plusargs("frq_dwell=%d", frq_dwell)) frq_dwell = LIVE_FRQ_DWELL;
  format = format_code(format_name);
  if (format != 0 && format != 1) finish(1'b0, {"live start runs QPSK or 16QAM, not ", format_name});
  held_off = $test$plusargs("held_off");

  for (int draw = 0; draw < draws; draw++) begin
    // Hold both resets while the next draw's channel takes over the ADC ports
    live_hold_resets();
    channel_on = !held_off;
    if (held_off) adc_valid = 1'b0;
    live_channel(format, seed + draw, (sf_offset + 2741 * draw) % (BLOCKS_PER_SF * P));
    ber = tb_ber_new(P);
    if (ber == null) finish(1'b0, "bit counter unavailable");
    live_release_resets();
    $display("[%0d] draw %0d: both resets released with the signal %s", cycle, draw,
             held_off ? "held off until APPLY_NOW" : "on");

    // Program once the core group serves the bus
    repeat (4) @(posedge clk);
    live_program(format, frq_dwell, held_off);
    live_judge($sformatf("draw %0d, seed %0d", draw, seed + draw), FORMAT_LOCK_LIMIT);
  end
  live_finish();
endtask

// Core reset in locked traffic with the signal kept on, then the same programming and a relock
task automatic run_live_reset_core();
  string format_name;
  int format, draws, frq_dwell, sf, status, width;
  bit arm;
  if (!$value$plusargs("format=%s", format_name)) format_name = "qpsk";
  if (!$value$plusargs("draws=%d", draws)) draws = 4;
  if (!$value$plusargs("frq_dwell=%d", frq_dwell)) frq_dwell = LIVE_FRQ_DWELL;
  format = format_code(format_name);
  if (format != 0 && format != 1) finish(1'b0, {"live reset runs QPSK or 16QAM, not ", format_name});

  // Lock through the same writes with the signal held off until the apply, then throttle the sink
  live_channel(format, seed, sf_offset);
  live_hold_resets();
  live_release_resets();
  repeat (4) @(posedge clk);
  live_program(format, frq_dwell, 1'b1);
  wait_lock(FORMAT_LOCK_LIMIT);
  live_throttle = 1'b1;
  repeat (BLOCKS_PER_SF) @(posedge clk);

  for (int draw = 0; draw < draws; draw++) begin
    // Reset at a drawn point, with a commit of a new LLR scale armed in some draws while locked
    repeat (live_random(BLOCKS_PER_SF)) @(posedge clk);
    arm = live_random(2) == 1;
    width = 1 + live_random(8);
    apb_read(tb_reg("SEQ_STATUS"), status);
    if (arm && (status & 'hf) == LOCKED_STEP) begin
      apb_write(tb_reg("CFG_DMP_SCALE"), (LIVE_LLR_SCALE + 8) * 32'h0101_0101);
      apb_read(tb_reg("SF_COUNT"), sf);
      apb_write(tb_reg("COMMIT_SF"), sf + 2);
      repeat (live_random(BLOCKS_PER_SF / 2)) @(posedge clk);
    end
    apb_read(tb_reg("COMMIT_STATUS"), status);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (width) @(negedge clk);
    rst_n = 1'b1;
    live_mark_release();
    $display("[%0d] draw %0d: core reset for %0d cycles with the signal on, COMMIT_STATUS %h before it",
             cycle, draw, width, status);

    // Program as after power-up and relock
    tb_ber_restart(ber);
    repeat (4) @(posedge clk);
    live_program(format, frq_dwell);
    live_judge($sformatf("draw %0d, %0d-cycle reset, commit %s", draw, width,
                         live_commit_state(status)), FORMAT_LOCK_LIMIT);
  end
  live_finish();
endtask
