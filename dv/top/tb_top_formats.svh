// Formats on the acceptance channel

import "DPI-C" function chandle tb_ber_new_shared(input chandle source);
import "DPI-C" function real tb_ber_theory(input int format, input real esn0_db);

localparam real ACCEPT_LINEWIDTH_HZ = 200.0e3;

// Acquisition limit of the specification, 2,000,000 symbols from the release of rst_n
localparam int FORMAT_LOCK_LIMIT = 2000000 / P;

// Bank delay of S/2 centres the impulse response in the part of the overlap-save span that is
// free of wrap-around. A bank at delay 0 wraps half of its response, which acts as noise.
localparam int FORMAT_BANK_DELAY = S / 2;

// Bit errors of one symbol come together, so the spread of an error count is taken as that of
// independent symbols, scaled to bits
localparam real FORMAT_SIGMAS = 3.0;

// Design budget of the specification for the whole receiver after acquisition, in dB from
// theory at BER 1e-3 on AWGN with the acceptance phase noise
function automatic real format_budget_db(input int format);
  return format <= 1 ? 1.0 : 1.5;
endfunction

// Frequency averaging while a dense format is acquired, as the frequency unit asks, and the
// recommended value that is committed again once the receiver is locked
localparam int FORMAT_TRACK_KC = 6;

function automatic int format_acquire_kc(input int format);
  case (format)
    1, 3: return 8;
    2: return 10;
    default: return FORMAT_TRACK_KC;
  endcase
endfunction

// Blocks of decision-directed operation after lock before scoring. The equalizer adapts once
// per block whatever P is, and the QPSK error rate at P = 32 stops falling after about 4,000
// blocks.
localparam int FORMAT_SETTLE_BLOCKS = 4096;

// Both streams are scored in one place against one sent record
chandle rtl_score;
chandle model_score;
bit     score_on = 1'b0;

// NCO delay seen while scoring, rounded to whole samples
int     nco_delay_min = 0;
int     nco_delay_max = 0;
bit     nco_delay_seen = 1'b0;

// RTL beat of this edge, taken before the DUT updates its outputs
logic                 rtl_accept_q = 1'b0;
logic                 rtl_held_q = 1'b0;
logic                 sink_ready_q = 1'b0;
logic [  W_TDATA-1:0] rtl_tdata_q;
logic [  W_TUSER-1:0] rtl_tuser_q;

always @(posedge clk) begin
  rtl_accept_q <= compare_on && m_axis_tvalid && m_axis_tready;
  rtl_held_q   <= prev_tvalid && !prev_tready;
  sink_ready_q <= m_axis_tready;
  rtl_tdata_q  <= m_axis_tdata;
  rtl_tuser_q  <= m_axis_tuser;
end

// Integer NCO delay of the model with its phase rounded in
function automatic int model_nco_delay();
  int values[PROBE_MAX];
  int status, delay;
  void'(msl_rx_model_probe(model, F_TIM_X + 2, values));
  status = values[3];
  delay = (status >> 16) & 'h3ff;
  if (delay >= 512) delay -= 1024;
  return delay + ((status & 'hffff) >= 'h8000 ? 1 : 0);
endfunction

// Score the RTL beat and the model beat of the last rising edge, both settled by now
always @(negedge clk) begin
  if (score_on) begin
    int tdata_words[TDATA_WORDS], tuser_words[TUSER_WORDS];
    int delay;

    // Score both streams the same way
    if (rtl_accept_q) begin
      tdata_words_of(rtl_tdata_q, tdata_words);
      tuser_words_of(rtl_tuser_q, tuser_words);
      void'(tb_ber_beat(rtl_score, cycle, int'(rtl_held_q), tdata_words, tuser_words));
    end
    if (compare_on && exp_tvalid != 0 && sink_ready_q)
      void'(tb_ber_beat(model_score, cycle, int'(rtl_held_q), exp_tdata, exp_tuser));

    // Track the NCO delay
    delay = model_nco_delay();
    if (!nco_delay_seen || delay < nco_delay_min) nco_delay_min = delay;
    if (!nco_delay_seen || delay > nco_delay_max) nco_delay_max = delay;
    nco_delay_seen = 1'b1;
  end
end

function automatic int format_code(input string name);
  case (name)
    "qpsk": return 0;
    "qam16": return 1;
    "qam32": return 2;
    "qam64": return 3;
    default: return -1;
  endcase
endfunction

// Set one channel setting, failing on a name the generator does not know
task automatic channel_set(input chandle handle, input string name, input real value);
  if (msl_channel_set_param(handle, name, value) != 0)
    finish(1'b0, {"channel generator has no setting ", name});
endtask

task automatic acceptance_channel(input chandle handle, input int format, input real esn0_db);
  channel_set(handle, "start_symbol", real'(sf_offset));
  channel_set(handle, "format", real'(format));
  channel_set(handle, "awgn_on", 1.0);
  channel_set(handle, "esn0_db", esn0_db);
  channel_set(handle, "linewidth_hz", ACCEPT_LINEWIDTH_HZ);
endtask

// Es/N0 at which theory reaches a given BER, by bisection
function automatic real theory_esn0(input int format, input real target);
  real low = -5.0, high = 40.0, middle;
  for (int k = 0; k < 40; k++) begin
    middle = (low + high) / 2.0;
    if (tb_ber_theory(format, middle) > target) low = middle;
    else high = middle;
  end
  return (low + high) / 2.0;
endfunction

// Print the running error counts of both streams
task automatic report_scores(input string label);
  $display("[%0d] %s: RTL %0d errors in %0d bits, model %0d errors in %0d bits, %0d beats", cycle,
           label, tb_ber_value(rtl_score, "errors"), tb_ber_value(rtl_score, "bits"),
           tb_ber_value(model_score, "errors"), tb_ber_value(model_score, "bits"),
           tb_ber_value(rtl_score, "beats"));
endtask

// Commit the recommended KC two superframes ahead and wait until it has passed the output
task automatic commit_track_kc();
  int sf, status, value;
  longint start = cycle;

  // Clear the done flag of the programming commit, then arm the new gains
  apb_write(tb_reg("IRQ_STATUS"), tb_reg("IRQ_COMMIT_DONE"));
  apb_write(tb_reg("CFG_FRQ"), FORMAT_TRACK_KC | (1 << 8) | (3 << 16));
  apb_read(tb_reg("SF_COUNT"), sf);
  apb_write(tb_reg("COMMIT_SF"), sf + 2);
  apb_read(tb_reg("COMMIT_STATUS"), status);
  if ((status & tb_reg("COMMIT_STATUS_PENDING")) == 0)
    finish(1'b0, $sformatf("KC commit for superframe %0d not pending (status %h)", sf + 2, status));
  $display("[%0d] KC %0d armed for superframe %0d", cycle, FORMAT_TRACK_KC, sf + 2);

  // Wait for the commit tag at the output
  do begin
    repeat (32) @(posedge clk);
    apb_read(tb_reg("IRQ_STATUS"), status);
    if ((status & tb_reg("IRQ_COMMIT_DONE")) == 0 && cycle - start > 4 * BLOCKS_PER_SF + 600)
      finish(1'b0, $sformatf("KC commit not done after %0d cycles (IRQ_STATUS %h)", cycle - start,
                             status));
  end while ((status & tb_reg("IRQ_COMMIT_DONE")) == 0);

  // Check what the units loaded
  apb_read(tb_reg("CFG_FRQ") + tb_reg("STG_OFFSET"), value);
  if (value != (FORMAT_TRACK_KC | (1 << 8) | (3 << 16)))
    finish(1'b0, $sformatf("staged CFG_FRQ reads %h after the KC commit", value));
  $display("[%0d] tracking with KC %0d", cycle, FORMAT_TRACK_KC);
endtask

// One format from cold start, every boundary and LLR against the model, BER of both
task automatic run_formats();
  string  name;
  int     format;
  int     settle_blocks;
  int     acquire_kc;
  real    esn0_db;
  longint release_cycle, lock_cycle, settle_cycle, target, next_report;
  longint bits, errors, unmatched, model_bits, model_errors, model_unmatched;
  longint latency_min, latency_max, latency_count, first_min, first_max;
  longint model_latency_min, model_latency_max;
  int     probe_total;
  int     delay_start;
  real    ber_rtl, ber_model, theory, theory_limit, sigma_low, sigma_high, penalty_db;
  int     bits_per_symbol;
  real    budget_db;
  string  reason;

  // Read the format, the noise level and the scoring plan
  if (!$value$plusargs("format=%s", name)) name = "qpsk";
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 10.0;
  if (!$value$plusargs("settle_blocks=%d", settle_blocks)) settle_blocks = FORMAT_SETTLE_BLOCKS;
  format = format_code(name);
  if (format < 0) finish(1'b0, {"unknown format ", name});
  if (!FMT_SUPPORT[format]) finish(1'b0, {name, " is not supported by this build"});
  acquire_kc = format_acquire_kc(format);
  void'($value$plusargs("kc=%d", acquire_kc));
  if (acquire_kc < 0 || acquire_kc > 31) finish(1'b0, "+kc out of its field");
  bits_per_symbol = format == 0 ? 2 : (format == 1 ? 4 : (format == 2 ? 5 : 6));
  budget_db = format_budget_db(format);
  theory = tb_ber_theory(format, esn0_db);
  theory_limit = tb_ber_theory(format, esn0_db - budget_db);
  $display("[%0d] format %s, Es/N0 %.2f dB, Wiener phase noise %.0f kHz, A = 96, KC %0d until lock and %0d after",
           cycle, name, esn0_db, ACCEPT_LINEWIDTH_HZ / 1.0e3, acquire_kc, FORMAT_TRACK_KC);
  $display("[%0d] AWGN theory BER %.3e, budget %.1f dB, theory %.3e at %.2f dB, %0d blocks to settle, %0d superframes to score",
           cycle, theory, budget_db, theory_limit, esn0_db - budget_db, settle_blocks, superframes);

  // Counters that read the sent record of the main one
  rtl_score = tb_ber_new_shared(ber);
  model_score = tb_ber_new_shared(ber);
  if (rtl_score == null || model_score == null) finish(1'b0, "bit counters unavailable");
  acceptance_channel(channel, format, esn0_db);

  // Cold start through the sequencer
  channel_on = 1'b1;
  reset_all();
  release_cycle = cycle - 8;
  program_receiver(format, 0.0, real'(FORMAT_BANK_DELAY), acquire_kc);
  wait_lock(FORMAT_LOCK_LIMIT - (cycle - release_cycle));
  lock_cycle = cycle;
  $display("[%0d] first LLR beat %0d symbols after reset release (limit 2,000,000)", cycle,
           (lock_cycle - release_cycle) * P);

  // Return to the tracking KC
  if (acquire_kc != FORMAT_TRACK_KC) commit_track_kc();
  settle_cycle = cycle;

  // Let the equalizer and the carrier loop settle
  target = beats_checked + longint'(settle_blocks);
  next_report = beats_checked + BLOCKS_PER_SF;
  while (beats_checked < target) begin
    @(posedge clk);
    if (beats_checked >= next_report) begin
      $display("[%0d] settling, %0d blocks since lock, %0d errors in %0d bits", cycle,
               beats_checked, tb_ber_value(ber, "errors"), tb_ber_value(ber, "bits"));
      next_report += BLOCKS_PER_SF;
    end
    if (cycle - settle_cycle > longint'(settle_blocks) + 4 * BLOCKS_PER_SF)
      finish(1'b0, $sformatf("only %0d beats in %0d cycles of settling", beats_checked,
                             cycle - settle_cycle));
  end

  // Take the signal delay into the latency count, then score both streams
  delay_start = model_nco_delay();
  tb_ber_delay(ber, ING_SKEW + 1 + FORMAT_BANK_DELAY + delay_start);
  $display("[%0d] scoring from here, NCO delay %0d samples", cycle, delay_start);
  score_on = 1'b1;
  target = longint'(superframes) * BLOCKS_PER_SF;
  next_report = BLOCKS_PER_SF;
  while (tb_ber_value(rtl_score, "beats") < target) begin
    @(posedge clk);
    if (tb_ber_value(rtl_score, "beats") >= next_report) begin
      report_scores($sformatf("superframe %0d", next_report / BLOCKS_PER_SF));
      next_report += BLOCKS_PER_SF;
    end
    if (cycle - settle_cycle > longint'(settle_blocks) + longint'(superframes + 8) * BLOCKS_PER_SF)
      finish(1'b0, $sformatf("only %0d beats scored in %0d cycles of settling and scoring",
                             tb_ber_value(rtl_score, "beats"), cycle - settle_cycle));
  end
  @(negedge clk);
  score_on = 1'b0;
  @(posedge clk);

  // Collect the results
  bits = tb_ber_value(rtl_score, "bits");
  errors = tb_ber_value(rtl_score, "errors");
  unmatched = tb_ber_value(rtl_score, "unmatched");
  latency_min = tb_ber_value(rtl_score, "latency_min");
  latency_max = tb_ber_value(rtl_score, "latency_max");
  latency_count = tb_ber_value(rtl_score, "latency_count");
  first_min = tb_ber_value(rtl_score, "first_min");
  first_max = tb_ber_value(rtl_score, "first_max");
  model_bits = tb_ber_value(model_score, "bits");
  model_errors = tb_ber_value(model_score, "errors");
  model_unmatched = tb_ber_value(model_score, "unmatched");
  model_latency_min = tb_ber_value(model_score, "latency_min");
  model_latency_max = tb_ber_value(model_score, "latency_max");
  probe_total = 0;
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  ber_rtl = bits > 0 ? real'(errors) / real'(bits) : 0.0;
  ber_model = model_bits > 0 ? real'(model_errors) / real'(model_bits) : 0.0;
  sigma_low = FORMAT_SIGMAS * $sqrt(theory * bits_per_symbol / real'(bits > 0 ? bits : 1));
  sigma_high = FORMAT_SIGMAS * $sqrt(theory_limit * bits_per_symbol / real'(bits > 0 ? bits : 1));
  penalty_db = errors > 0 ? esn0_db - theory_esn0(format, ber_rtl) : 0.0;
  $display("[%0d] %0d beats, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches",
           cycle, beats, mismatches, apb_mismatches, probe_total);
  $display("[%0d] RTL BER %.3e (%0d errors in %0d bits), model BER %.3e (%0d errors in %0d bits)",
           cycle, ber_rtl, errors, bits, ber_model, model_errors, model_bits);
  $display("[%0d] theory %.3e, accepted %.3e to %.3e (theory %.1f dB lower plus %.0f sigma), loss against theory %.2f dB, budget %.1f dB",
           cycle, theory, theory - sigma_low, theory_limit + sigma_high, budget_db, FORMAT_SIGMAS,
           penalty_db, budget_db);
  $display("[%0d] ADC-to-LLR latency %0d to %0d cycles over %0d blocks (specified %0d), %0d to %0d from the first symbol, NCO delay %0d to %0d",
           cycle, latency_min, latency_max, latency_count, spec_latency, first_min, first_max,
           nco_delay_min, nco_delay_max);

  // Judge
  reason = "";
  if (mismatches != 0) reason = $sformatf("%0d LLR stream mismatches against the model", mismatches);
  else if (apb_mismatches != 0) reason = $sformatf("%0d APB mismatches against the model", apb_mismatches);
  else if (probe_total != 0) reason = $sformatf("%0d unit boundary mismatches against the model", probe_total);
  else if (apb_errors != 0) reason = $sformatf("%0d APB transfers refused", apb_errors);
  else if (bits == 0 || model_bits == 0) reason = "no payload bits scored";
  else if (unmatched != 0 || model_unmatched != 0)
    reason = $sformatf("%0d RTL and %0d model blocks match no sent superframe", unmatched,
                       model_unmatched);
  else if (bits != model_bits || errors != model_errors)
    reason = $sformatf("RTL has %0d errors in %0d bits, model %0d in %0d", errors, bits,
                       model_errors, model_bits);
  else if (ber_rtl < theory - sigma_low)
    reason = $sformatf("BER %.3e below AWGN theory %.3e", ber_rtl, theory);
  else if (ber_rtl > theory_limit + sigma_high)
    reason = $sformatf("BER %.3e above %.3e, the budget of %.1f dB plus %.0f sigma", ber_rtl,
                       theory_limit + sigma_high, budget_db, FORMAT_SIGMAS);
  else if (latency_count == 0) reason = "latency not measured";
  else if (nco_delay_min != nco_delay_max)
    reason = $sformatf("NCO delay moved from %0d to %0d samples while scoring", nco_delay_min,
                       nco_delay_max);
  else if (latency_min != latency_max || first_min != first_max)
    reason = $sformatf("latency varies from %0d to %0d cycles", latency_min, latency_max);
  else if (model_latency_min != latency_min || model_latency_max != latency_max)
    reason = $sformatf("model latency %0d, RTL %0d", model_latency_min, latency_min);
  else if (latency_max > 600) reason = $sformatf("latency %0d cycles above 600", latency_max);
  else if (latency_min != spec_latency)
    reason = $sformatf("latency %0d cycles, specified %0d", latency_min, spec_latency);
  else if (input_stalls != 0) reason = $sformatf("%0d cycles without ADC samples", input_stalls);
  else if (missing_blocks != 0 || bubbles != 0)
    reason = $sformatf("%0d blocks missing and %0d bubbles in the stream", missing_blocks, bubbles);
  finish(reason == "", reason);
endtask
