// Formats on the acceptance channel

localparam real ACCEPT_LINEWIDTH_HZ = 200.0e3;

// Cold start limit, enough for several passes of the sequencer at P = 32
localparam int FORMAT_LOCK_LIMIT = 60000;

// Second channel with the same seed and settings, for the model's own bit record
chandle twin_channel;
chandle twin_ber;
bit     twin_on = 1'b0;
bit     twin_step = 1'b0;
int     twin_freq_corr = 0;

// Sample what the first channel sees at this edge
always @(posedge clk) begin
  twin_step      <= twin_on && channel_on;
  twin_freq_corr <= int'($signed(synth_freq_corr));
end

// The model outputs of this edge are settled by the falling edge
always @(negedge clk) begin
  if (twin_on) begin
    int xi[S], xq[S], yi[S], yq[S];
    int tx_x[2*P], tx_y[2*P], bits_x[P], bits_y[P], info[P];
    int clip_count;
    real delay_samples;

    // Count the model's beats against the transmitted bits
    if (compare_on && exp_tvalid != 0) void'(tb_ber_rx(twin_ber, cycle, exp_tdata, exp_tuser));

    // Record the block the first channel sent at this edge
    if (twin_step) begin
      msl_channel_next(twin_channel, twin_freq_corr, xi, xq, yi, yq, tx_x, tx_y, bits_x, bits_y,
                       info, clip_count, delay_samples);
      tb_ber_tx(twin_ber, cycle + 1, bits_x, bits_y, info);
    end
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

// One format from cold start, every boundary and LLR against the model, BER of both
task automatic run_formats();
  string  name;
  int     format;
  real    esn0_db;
  longint target, reported;
  longint bits, errors, model_bits, model_errors;
  int     latency_min, latency_max, latency_count;
  int     model_latency_min, model_latency_max, model_latency_count;
  int     probe_total;
  real    ber_rtl, ber_model;
  string  reason;

  // Read the format and the noise level
  if (!$value$plusargs("format=%s", name)) name = "qpsk";
  if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 10.0;
  format = format_code(name);
  if (format < 0) finish(1'b0, {"unknown format ", name});
  if (!FMT_SUPPORT[format]) finish(1'b0, {name, " is not supported by this build"});
  $display("[%0d] format %s, Es/N0 %.1f dB, Wiener phase noise %.0f kHz, A = 96", cycle, name,
           esn0_db, ACCEPT_LINEWIDTH_HZ / 1.0e3);

  // Two identical channels, the second one only for the model's bit record
  twin_channel = msl_channel_new(P, seed);
  twin_ber = tb_ber_new(P);
  if (twin_channel == null || twin_ber == null) finish(1'b0, "second channel unavailable");
  acceptance_channel(channel, format, esn0_db);
  acceptance_channel(twin_channel, format, esn0_db);
  twin_on = 1'b1;

  // Cold start through the sequencer
  channel_on = 1'b1;
  reset_all();
  program_receiver(format);
  wait_lock(FORMAT_LOCK_LIMIT);

  // Score superframes of payload
  target = beats_checked + longint'(superframes) * BLOCKS_PER_SF;
  reported = beats_checked;
  while (beats_checked < target) begin
    @(posedge clk);
    if (beats_checked >= reported + BLOCKS_PER_SF) begin
      reported = beats_checked;
      $display("[%0d] %0d beats scored", cycle, beats_checked);
    end
  end
  @(negedge clk);

  // Collect the results
  tb_ber_report(ber, bits, errors, latency_min, latency_max, latency_count);
  tb_ber_report(twin_ber, model_bits, model_errors, model_latency_min, model_latency_max,
                model_latency_count);
  probe_total = 0;
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  ber_rtl = bits > 0 ? real'(errors) / real'(bits) : 0.0;
  ber_model = model_bits > 0 ? real'(model_errors) / real'(model_bits) : 0.0;
  $display("[%0d] %0d beats, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches",
           cycle, beats, mismatches, apb_mismatches, probe_total);
  $display("[%0d] RTL BER %.3e (%0d errors in %0d bits), model BER %.3e (%0d errors in %0d bits)",
           cycle, ber_rtl, errors, bits, ber_model, model_errors, model_bits);
  $display("[%0d] ADC-to-LLR latency %0d to %0d cycles over %0d superframes", cycle, latency_min,
           latency_max, latency_count);

  // Judge
  reason = "";
  if (mismatches != 0) reason = $sformatf("%0d LLR stream mismatches against the model", mismatches);
  else if (apb_mismatches != 0) reason = $sformatf("%0d APB mismatches against the model", apb_mismatches);
  else if (probe_total != 0) reason = $sformatf("%0d unit boundary mismatches against the model", probe_total);
  else if (apb_errors != 0) reason = $sformatf("%0d APB transfers refused", apb_errors);
  else if (bits == 0 || model_bits == 0) reason = "no payload bits scored";
  else if (bits != model_bits || errors != model_errors)
    reason = $sformatf("RTL has %0d errors in %0d bits, model %0d in %0d", errors, bits,
                       model_errors, model_bits);
  else if (latency_count == 0) reason = "latency not measured";
  else if (latency_min != latency_max) reason = $sformatf("latency varies from %0d to %0d", latency_min, latency_max);
  else if (latency_min != spec_latency && latency_min != spec_latency + 1)
    reason = $sformatf("latency %0d cycles, specified %0d (or one more)", latency_min, spec_latency);
  else if (input_stalls != 0) reason = $sformatf("%0d cycles without ADC samples", input_stalls);
  else if (missing_blocks != 0 || bubbles != 0)
    reason = $sformatf("%0d blocks missing and %0d bubbles in the stream", missing_blocks, bubbles);
  finish(reason == "", reason);
endtask
