// Slips flow

import "DPI-C" function chandle tb_slips_new(input int p);
import "DPI-C" function void tb_slips_tx(input chandle h, input int bits_x[], input int bits_y[],
                                         input int info[]);
import "DPI-C" function longint tb_slips_beat(input chandle h, input int tdata[],
                                              input int tuser[], output int slot_errors[]);

localparam int SLIP_SUB = 32;
localparam int SLIP_PILOTS_PER_SF = SF_LEN / SLIP_SUB;

// The step is applied to the shaped field, so the pulse tails carry it into the matched filter
// output of the few symbols before it. Those symbols are not judged.
localparam int SLIP_ISI_BEFORE = 4;
localparam int SLIP_ISI_AFTER = 1;

// Inner-ring limit of 32QAM in estimator units
localparam int QAM32_LIMIT = CPR_W == 9 ? 56 : 28;
localparam int QAM32_E = 8;

// Sent record of a second channel, which carries the same bits without the slips
chandle slips_twin;
chandle slips_score;
bit     slips_on = 1'b0;

// Scheduled steps, by global superframe position of the symbol
longint slip_gp[$];
int     slip_pols[$];
int     slip_turn[$];

// Quadrant correction per pilot, predicted by the pilot vote
localparam int VOTE_MAX = 4 * SLIP_PILOTS_PER_SF;
int     vote_first;
int     vote_last;
int     vote_c[2][VOTE_MAX];
int     vote_count;

// Judgement of every received payload symbol
longint slips_scored = 0;
longint slips_bit_errors = 0;
longint slips_isi_symbols = 0;
longint slips_rotated = 0;
longint slips_unexpected = 0;
longint slips_uncaught = 0;
longint slips_wrong_marks = 0;
longint slips_lost_beats = 0;
longint slips_wrong_format = 0;
longint slips_first_sf = -1;
longint slips_last_sf = -1;
longint frame_corrections = 0;
longint sf_unexpected[longint];
longint sf_symbols[longint];

// Format switch, from the first sent superframe of the new format
longint switch_sf = -1;
int     slips_new_format = 0;
int     slips_old_format = 0;

// 32QAM symbols at the estimator input, by distance from the limit
bit     limit_armed = 1'b0;
bit     limit_on = 1'b0;
longint limit_symbols = 0;
longint limit_hits = 0;
longint limit_near = 0;
int     limit_below = -1;
int     limit_above = 1 << 20;
longint limit_sf_symbols = 0;
longint limit_sf_hits = 0;
int     limit_sf_below = -1;
int     limit_sf_above = 1 << 20;
int     limit_sf_count = 0;

// Beat accepted at the last edge
logic   slips_beat = 1'b0;
logic   [W_TDATA-1:0] slips_tdata;
logic   [W_TUSER-1:0] slips_tuser;

// Step the twin with the main channel
always @(posedge clk) begin
  if (slips_on && channel_on) begin
    int xi[S], xq[S], yi[S], yq[S];
    int tx_x[2*P], tx_y[2*P], bits_x[P], bits_y[P], info[P];
    int clip_count;
    real delay_samples;
    msl_channel_next(slips_twin, 0, xi, xq, yi, yq, tx_x, tx_y, bits_x, bits_y, info,
                     clip_count, delay_samples);
    tb_slips_tx(slips_score, bits_x, bits_y, info);
  end
end

// Capture each accepted beat and count the frame unit's corrections
always @(posedge clk) begin
  slips_beat  <= slips_on && compare_on && m_axis_tvalid && m_axis_tready;
  slips_tdata <= m_axis_tdata;
  slips_tuser <= m_axis_tuser;
  if (slips_on && compare_on) frame_corrections += longint'(u_dut.frm_slip_count);
end

function automatic int quarter(input int value);
  return ((value % 4) + 4) % 4;
endfunction

// Net turn of one polarization at a global symbol position
function automatic int turn_at(input int pol, input longint gp);
  int turn = 0;
  foreach (slip_gp[k]) if (slip_gp[k] <= gp && ((slip_pols[k] >> pol) & 1)) turn += slip_turn[k];
  return quarter(turn);
endfunction

function automatic bit near_slip(input longint gp);
  foreach (slip_gp[k])
    if (gp >= slip_gp[k] - SLIP_ISI_BEFORE && gp <= slip_gp[k] + SLIP_ISI_AFTER) return 1'b1;
  return 1'b0;
endfunction

function automatic int correction_at(input int pol, input longint pilot);
  if (pilot <= vote_first) return 0;
  if (pilot >= vote_last) return vote_c[pol][vote_last-vote_first];
  return vote_c[pol][pilot-vote_first];
endfunction

// Run the pilot vote of the frame unit on the scheduled steps
function automatic void plan_corrections();
  longint low, high;
  low  = slip_gp[0];
  high = slip_gp[0];
  foreach (slip_gp[k]) begin
    if (slip_gp[k] < low) low = slip_gp[k];
    if (slip_gp[k] > high) high = slip_gp[k];
  end
  vote_first = int'(low / SLIP_SUB) - 3;
  vote_last  = int'(high / SLIP_SUB) + 3;
  vote_count = 0;
  if (vote_last - vote_first >= VOTE_MAX) $fatal(1, "steps spread over too many pilots");
  for (int pol = 0; pol < 2; pol++) begin
    int a[VOTE_MAX+1];
    for (int i = 0; i <= vote_last - vote_first + 1; i++)
      a[i] = turn_at(pol, longint'(vote_first + i) * SLIP_SUB);

    // Rules of the frame unit for sub-block i with votes i - 1, i and i + 1
    vote_c[pol][0] = a[0];
    for (int i = 1; i <= vote_last - vote_first; i++) begin
      int c;
      if (a[i] == a[i-1] || a[i] == a[i+1]) c = a[i];
      else if (a[i-1] == a[i+1]) c = a[i-1];
      else c = vote_c[pol][i-1];
      if (c != vote_c[pol][i-1]) vote_count++;
      vote_c[pol][i] = c;
    end
  end
endfunction

// Schedule one step in the main channel only
task automatic add_slip(input longint sf, input int pilot, input int lane, input int pols,
                        input int turn);
  longint gp = sf * SF_LEN + pilot * SLIP_SUB + lane;
  string names[4] = '{"none", "X", "Y", "X and Y"};
  channel_set(channel, "slip_at", real'(gp - sf_offset));
  channel_set(channel, "slip_pols", real'(pols));
  channel_set(channel, "slip_turn", real'(turn));
  slip_gp.push_back(gp);
  slip_pols.push_back(pols);
  slip_turn.push_back(turn);
  $display("[%0d] step of %0d quadrants on %s at superframe %0d, pilot %0d, lane %0d (symbol %0d)",
           cycle, turn, names[pols&3], sf, pilot, lane, gp - sf_offset);
endtask

// Estimator word of one part: cut to CPR_W bits, low bits masked for 32QAM
function automatic int estimator_part(input int value);
  int t;
  t = value >>> (W_SYM - CPR_W);
  t = t & ~((1 << (CPR_W - QAM32_E)) - 1);
  if (t == -(1 << (CPR_W - 1))) t = t + (1 << (CPR_W - QAM32_E));
  return t < 0 ? -t : t;
endfunction

// Distance of 32QAM symbols on the estimator input from the inner-ring limit, from the
// block that carries the commit on
always @(posedge clk) begin
  if (limit_armed && u_dut.frq_tag[TAG_COMMIT]) limit_on = 1'b1;

  // Report each receiver superframe on its own, because the constellation settles after the
  // switch
  if (limit_on && u_dut.frq_tag[TAG_VALID] && u_dut.frq_tag[TAG_SFS] && limit_sf_symbols != 0) begin
    $display("[%0d] 32QAM superframe %0d after the commit: %0d symbols, %0d on L, nearest %0d below and %0d at or above",
             cycle, limit_sf_count, limit_sf_symbols, limit_sf_hits, limit_sf_below,
             limit_sf_above);
    limit_sf_count++;
    limit_sf_symbols = 0;
    limit_sf_hits = 0;
    limit_sf_below = -1;
    limit_sf_above = 1 << 20;
  end

  if (limit_on && u_dut.frq_tag[TAG_VALID]) begin
    for (int k = 0; k < P; k++) begin
      for (int pol = 0; pol < 2; pol++) begin
        logic [W_SYM_BUS-1:0] bus;
        int u, v, mag;
        bus = pol == 0 ? u_dut.frq_x : u_dut.frq_y;
        u = estimator_part(int'($signed(bus[2*k*W_SYM+:W_SYM])));
        v = estimator_part(int'($signed(bus[(2*k+1)*W_SYM+:W_SYM])));
        mag = u > v ? u + (v >> 1) : v + (u >> 1);
        limit_symbols++;
        limit_sf_symbols++;
        if (mag == QAM32_LIMIT) begin
          limit_hits++;
          limit_sf_hits++;
        end
        if (mag >= QAM32_LIMIT - 2 && mag <= QAM32_LIMIT + 2) limit_near++;
        if (mag < QAM32_LIMIT && mag > limit_below) limit_below = mag;
        if (mag >= QAM32_LIMIT && mag < limit_above) limit_above = mag;
        if (mag < QAM32_LIMIT && mag > limit_sf_below) limit_sf_below = mag;
        if (mag >= QAM32_LIMIT && mag < limit_sf_above) limit_sf_above = mag;
      end
    end
  end
end

// Judge every payload symbol of a received beat against the sent label
always @(negedge clk) begin
  if (slips_beat) begin
    int tdata_words[TDATA_WORDS], tuser_words[TUSER_WORDS], errors[2*P];
    longint sf;
    int bidx, format;
    tdata_words_of(slips_tdata, tdata_words);
    tuser_words_of(slips_tuser, tuser_words);
    sf = tb_slips_beat(slips_score, tdata_words, tuser_words, errors);
    bidx = int'(slips_tuser[TUSER_BIDX_LSB+:W_BIDX]);
    format = int'(slips_tuser[TUSER_FMT_LSB+:2]);
    if (sf == -2) slips_lost_beats++;
    if (sf >= 0) begin
      if (slips_first_sf < 0) slips_first_sf = sf;
      slips_last_sf = sf;

      // Blocks from the switch on carry the new format, earlier ones the old format
      if (switch_sf >= 0 && format != (sf >= switch_sf ? slips_new_format : slips_old_format)) begin
        slips_wrong_format++;
        if (slips_wrong_format <= REPORT_LIMIT)
          $display("[%0d] block %0d of sent superframe %0d carries format %0d", cycle, bidx, sf,
                   format);
      end

      for (int m = 0; m < 2 * P; m++) begin
        longint gp;
        int pol, expect_turn;
        gp  = sf * SF_LEN + bidx * P + m / 2;
        pol = m % 2;
        if (errors[m] == -2) slips_wrong_marks++;
        if (errors[m] < 0) continue;
        slips_scored++;
        slips_bit_errors += errors[m];
        if (!sf_symbols.exists(sf)) begin
          sf_symbols[sf] = 0;
          sf_unexpected[sf] = 0;
        end
        sf_symbols[sf]++;
        expect_turn = slip_gp.size() == 0 ? 0 :
            quarter(turn_at(pol, gp) - correction_at(pol, gp / SLIP_SUB));
        if (slip_gp.size() != 0 && near_slip(gp)) begin
          slips_isi_symbols++;
        end else if (expect_turn != 0) begin
          slips_rotated++;
          if (errors[m] == 0) begin
            slips_uncaught++;
            if (slips_uncaught <= REPORT_LIMIT)
              $display("[%0d] %s symbol at superframe %0d position %0d should still be turned by %0d quadrants, but its bits are right",
                       cycle, pol ? "Y" : "X", sf, gp % SF_LEN, expect_turn);
          end
        end else if (errors[m] != 0) begin
          slips_unexpected++;
          sf_unexpected[sf]++;
          if (slips_unexpected <= REPORT_LIMIT)
            $display("[%0d] %s symbol at superframe %0d position %0d has %0d bit errors",
                     cycle, pol ? "Y" : "X", sf, gp % SF_LEN, errors[m]);
        end
      end
    end
  end
end

function automatic longint sf_of_symbol(input longint symbol);
  return (longint'(sf_offset) + symbol) / SF_LEN;
endfunction

task automatic read_reg(input string name, output int value);
  apb_read(tb_reg(name), value);
endtask

// Sent superframe that the receiver counts as SF_COUNT, found from the block position
task automatic superframe_delta(output longint delta);
  int bidx_first, bidx_again, count, lag, position;
  longint adc_block, symbol;
  do begin
    read_reg("TIMER", bidx_first);
    adc_block = longint'(msl_channel_get_param(channel, "adc_block"));
    read_reg("SF_COUNT", count);
    read_reg("TIMER", bidx_again);
    bidx_first = bidx_first & 'hff;
    bidx_again = bidx_again & 'hff;
  end while (bidx_again < bidx_first);

  // The ADC block on the port leads the block at the timing output by a few blocks
  symbol = (adc_block - 1) * P;
  position = int'((longint'(sf_offset) + symbol) % SF_LEN);
  lag = (position / P - bidx_first + BLOCKS_PER_SF) % BLOCKS_PER_SF;
  delta = sf_of_symbol(symbol - longint'(lag) * P) - longint'(count);
  $display("[%0d] timing output at block %0d of superframe %0d, %0d blocks behind the ADC, sent superframe %0d",
           cycle, bidx_first, count, lag, longint'(count) + delta);
endtask

// Wait until every beat of a sent superframe has been judged
task automatic wait_sent_superframe(input longint sf, input longint limit);
  longint start = cycle;
  while (slips_last_sf <= sf) begin
    if (cycle - start > limit) finish(1'b0, $sformatf("superframe %0d not received within %0d cycles", sf, limit));
    @(posedge clk);
  end
endtask

function automatic string slips_reason(input int slip_delta, input int lock_losses);
  int probe_total = 0;
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  if (mismatches != 0) return $sformatf("%0d LLR stream mismatches against the model", mismatches);
  if (apb_mismatches != 0) return $sformatf("%0d APB mismatches against the model", apb_mismatches);
  if (probe_total != 0) return $sformatf("%0d unit boundary mismatches against the model", probe_total);
  if (apb_errors != 0) return $sformatf("%0d APB transfers refused", apb_errors);
  if (slips_scored == 0) return "no payload symbol judged";
  if (slips_lost_beats != 0) return $sformatf("%0d beats fell out of the sent record", slips_lost_beats);
  if (slips_wrong_marks != 0) return $sformatf("%0d payload marks wrong", slips_wrong_marks);
  if (slips_wrong_format != 0) return $sformatf("%0d blocks in the wrong format", slips_wrong_format);
  if (slips_unexpected != 0)
    return $sformatf("%0d symbols with bit errors outside the stretches from a step to its next pilot", slips_unexpected);
  if (slips_uncaught != 0)
    return $sformatf("%0d symbols corrected before the pilot that shows their step", slips_uncaught);
  if (slip_delta != vote_count)
    return $sformatf("MON_SLIP grew by %0d, the pilot vote gives %0d corrections", slip_delta, vote_count);
  if (frame_corrections != vote_count)
    return $sformatf("frame unit counted %0d corrections, the pilot vote gives %0d", frame_corrections, vote_count);
  if (lock_losses != 0) return $sformatf("%0d losses of lock", lock_losses);
  if (input_stalls != 0) return $sformatf("%0d cycles without ADC samples", input_stalls);
  if (missing_blocks != 0 || bubbles != 0)
    return $sformatf("%0d blocks missing and %0d bubbles in the stream", missing_blocks, bubbles);
  return "";
endfunction

// Quadrant steps at chosen symbols, optionally in the superframe of a format switch
task automatic run_slips();
  string scenario, reason;
  longint sf, delta, commit_rx;
  int slips_before, slips_after, loss_before, loss_after, status, sent, pairs, value;
  int with_steps;
  real esn0_db;

  if (!$value$plusargs("scenario=%s", scenario)) scenario = "steps";
  if (!$value$plusargs("steps=%d", with_steps)) with_steps = 1;
  $display("[%0d] slips scenario %s", cycle, scenario);

  // Twin channel and independent scorer
  slips_twin  = msl_channel_new(P, seed);
  slips_score = tb_slips_new(P);
  if (slips_twin == null || slips_score == null) finish(1'b0, "second channel unavailable");
  channel_set(slips_twin, "start_symbol", real'(sf_offset));
  slips_on = 1'b1;

  // Lock on clean QPSK
  start_traffic();
  while (slips_first_sf < 0) @(posedge clk);
  wait_sent_superframe(slips_first_sf, 4 * BLOCKS_PER_SF + 400);
  read_reg("MON_SLIP", slips_before);
  read_reg("MON_LOCK_LOSS", loss_before);
  frame_corrections = 0;
  $display("[%0d] paired with sent superframe %0d, MON_SLIP %0d", cycle, slips_first_sf,
           slips_before);

  // Steps two superframes ahead of the transmitter
  sf = sf_of_symbol(longint'(msl_channel_get_param(channel, "tx_symbol"))) + 2;
  if (scenario == "steps") begin
    // Isolated steps, on and next to pilots
    add_slip(sf, 10, 13, 1, 1);
    add_slip(sf, 20, 0, 2, 3);
    add_slip(sf, 30, 1, 3, 2);
    add_slip(sf, 40, 31, 1, 3);
    add_slip(sf, 60, 17, 2, 1);
    add_slip(sf, 62, 5, 2, 1);

    // Two steps between the same two pilots, net turn and cancelling
    add_slip(sf, 80, 5, 1, 1);
    add_slip(sf, 80, 20, 1, 2);
    add_slip(sf, 100, 3, 2, 1);
    add_slip(sf, 100, 25, 2, 3);

    // Steps in neighbouring pilot periods
    add_slip(sf, 120, 10, 1, 1);
    add_slip(sf, 121, 10, 1, 1);

    // Two steps in one 128-symbol block with a pilot period between them, then one per
    // polarization
    add_slip(sf, 160, 9, 1, 1);
    add_slip(sf, 162, 9, 1, 1);
    add_slip(sf, 168, 4, 1, 1);
    add_slip(sf, 170, 4, 2, 3);
  end else if (scenario == "switch") begin
    // Arm a 32QAM commit and switch the transmitter at the same boundary
    if (!FMT_SUPPORT[2]) finish(1'b0, "32QAM is not supported by this build");
    slips_old_format = 0;
    slips_new_format = 2;
    superframe_delta(delta);
    read_reg("SF_COUNT", value);
    commit_rx = longint'(value) + 4;
    switch_sf = commit_rx + delta;
    apb_write(tb_reg("CFG_MODE"), slips_new_format | (2 << 4));
    apb_write(tb_reg("COMMIT_SF"), int'(commit_rx));
    read_reg("COMMIT_STATUS", status);
    if ((status & tb_reg("COMMIT_STATUS_PENDING")) == 0) finish(1'b0, "commit not pending after the arm");
    $display("[%0d] 32QAM commit armed for superframe %0d, sent superframe %0d", cycle,
             commit_rx, switch_sf);

    // Switch both channels in the middle of the superframe before
    while (sf_of_symbol(longint'(msl_channel_get_param(channel, "tx_symbol"))) < switch_sf - 1 ||
           ((longint'(sf_offset) + longint'(msl_channel_get_param(channel, "tx_symbol"))) % SF_LEN) < 1000)
      @(posedge clk);
    if (sf_of_symbol(longint'(msl_channel_get_param(channel, "tx_symbol"))) != switch_sf - 1)
      finish(1'b0, "transmitter passed the switch superframe before the arm");
    channel_set(channel, "next_format", real'(slips_new_format));
    channel_set(slips_twin, "next_format", real'(slips_new_format));

    // Steps just before the boundary and inside the first 32QAM superframe
    if (with_steps != 0) begin
      add_slip(switch_sf - 1, 255, 20, 1, 1);
      add_slip(switch_sf, 3, 7, 2, 1);
      add_slip(switch_sf, 100, 15, 1, 2);
      add_slip(switch_sf, 200, 30, 3, 3);
    end
    limit_armed = 1'b1;
    sf = switch_sf;
  end else begin
    finish(1'b0, {"unknown slips scenario ", scenario});
  end
  if (slip_gp.size() != 0) plan_corrections();

  // Run past the stepped superframe and a clean one after it
  wait_sent_superframe(sf + superframes, (superframes + 4) * BLOCKS_PER_SF + 400);
  read_reg("MON_SLIP", slips_after);
  read_reg("MON_LOCK_LOSS", loss_after);
  sent  = int'(msl_channel_get_param(channel, "slips_sent"));
  pairs = 0;
  foreach (slip_gp[k]) pairs += (slip_pols[k] & 1) + (slip_pols[k] >> 1);

  // Report
  $display("[%0d] %0d steps sent of %0d scheduled, %0d polarization steps", cycle, sent,
           slip_gp.size(), pairs);
  $display("[%0d] corrections: MON_SLIP %0d, frame unit %0d, pilot vote %0d", cycle,
           slips_after - slips_before, frame_corrections, vote_count);
  $display("[%0d] sent superframes %0d to %0d judged: %0d payload symbols, %0d bit errors, %0d still turned as expected, %0d next to a step",
           cycle, slips_first_sf, slips_last_sf, slips_scored, slips_bit_errors, slips_rotated,
           slips_isi_symbols);
  $display("[%0d] %0d symbols with unexpected bit errors, %0d turned symbols without errors",
           cycle, slips_unexpected, slips_uncaught);
  foreach (sf_symbols[k])
    $display("[%0d] sent superframe %0d: %0d payload symbols, %0d with unexpected bit errors", cycle,
             k, sf_symbols[k], sf_unexpected[k]);
  if (limit_on) begin
    $display("[%0d] 32QAM estimator inputs: %0d symbols, %0d exactly on L = %0d, %0d within 2 of it",
             cycle, limit_symbols, limit_hits, QAM32_LIMIT, limit_near);
    $display("[%0d] nearest below L %0d, nearest at or above L %0d", cycle, limit_below,
             limit_above);
  end

  // Judge
  reason = slips_reason(slips_after - slips_before, loss_after - loss_before);
  if (reason == "" && sent != slip_gp.size())
    reason = $sformatf("%0d steps sent, %0d scheduled", sent, slip_gp.size());
  finish(reason == "", reason);
endtask
