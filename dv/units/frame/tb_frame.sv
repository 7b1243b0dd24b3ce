// Frame unit testbench

module tb_frame;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"
  `include "msl_model.svh"

  import "DPI-C" function int msl_channel_sync_symbol(input int pol, input int index);
  import "DPI-C" function int msl_channel_pilot_symbol(input int pol, input int period);

  localparam integer WATCHDOG = 400000;
  localparam integer HIST_BLOCKS = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg reset_request = 1'b1;
  reg search_request = 1'b0;
  reg [W_SYM_BUS-1:0] cpr_x = '0;
  reg [W_SYM_BUS-1:0] cpr_y = '0;
  reg [W_TAG-1:0] cpr_tag = '0;
  reg seq_frm_search = 1'b0;
  reg [3:0] reg_frm_loss_n = 4'd2;
  wire [W_SYM_BUS-1:0] frm_x;
  wire [W_SYM_BUS-1:0] frm_y;
  wire [W_TAG-1:0] frm_tag;
  wire frm_found;
  wire [W_LANE-1:0] frm_offset;
  wire [W_BIDX-1:0] frm_sf_bidx;
  wire frm_swap;
  wire frm_locked;
  wire frm_lost;
  wire [W_SLIP-1:0] frm_slip_count;
  wire frm_align_step;
  wire frm_align_dir;
  wire [W_PERR-1:0] frm_pilot_err;
  wire frm_pilot_valid;
  wire [W_PEVM_CORR-1:0] frm_pevm_corr_x;
  wire [W_PEVM_CORR-1:0] frm_pevm_corr_y;
  wire [W_PEVM_POW-1:0] frm_pevm_pow_x;
  wire [W_PEVM_POW-1:0] frm_pevm_pow_y;
  wire frm_pevm_valid;

  msl_frame dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cpr_x          (cpr_x),
      .cpr_y          (cpr_y),
      .cpr_tag        (cpr_tag),
      .seq_frm_search (seq_frm_search),
      .reg_frm_loss_n (reg_frm_loss_n),
      .frm_x          (frm_x),
      .frm_y          (frm_y),
      .frm_tag        (frm_tag),
      .frm_found      (frm_found),
      .frm_offset     (frm_offset),
      .frm_sf_bidx    (frm_sf_bidx),
      .frm_swap       (frm_swap),
      .frm_locked     (frm_locked),
      .frm_lost       (frm_lost),
      .frm_slip_count (frm_slip_count),
      .frm_align_step (frm_align_step),
      .frm_align_dir  (frm_align_dir),
      .frm_pilot_err  (frm_pilot_err),
      .frm_pilot_valid(frm_pilot_valid),
      .frm_pevm_corr_x(frm_pevm_corr_x),
      .frm_pevm_corr_y(frm_pevm_corr_y),
      .frm_pevm_pow_x (frm_pevm_pow_x),
      .frm_pevm_pow_y (frm_pevm_pow_y),
      .frm_pevm_valid (frm_pevm_valid)
  );

  always #5 clk = ~clk;

  chandle model;
  int in_x[2*P];
  int in_y[2*P];
  int exp_x[2*P];
  int exp_y[2*P];
  int exp_tag;
  int exp_found;
  int exp_offset;
  int exp_sf_bidx;
  int exp_swap;
  int exp_locked;
  int exp_lost;
  int exp_slip_count;
  int exp_align_step;
  int exp_align_dir;
  int exp_pilot_err;
  int exp_pilot_valid;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int seed = 1;

  // Transmit stream state
  longint block_count = 0;
  int sf_start = 0;
  int quad_x = 0;
  int quad_y = 0;
  int swap = 0;
  int noise = 12;
  int frame_on = 1;
  int timing_shift = 0;
  longint slip_at = -1;
  int slip_pol = 0;
  int tag_base = 0;
  int aligned = 0;
  string test_name = "all";

  // Quadrant steps at chosen stream positions, per polarization
  longint step_at[2][$];
  int step_turn[2][$];

  // Format of the symbols sent and the block that commits the next one
  int format = 1;
  int epoch = 0;
  longint switch_block = -1;
  int switch_format = 0;

  // Sign bits and tags of recent blocks, for the symbol check after correction
  int tx_hist[2][HIST_BLOCKS][P];
  int tag_hist[HIST_BLOCKS];
  bit sign_check = 1'b0;
  int sign_errors = 0;
  int signs_checked = 0;

  // Event counters seen on the DUT outputs
  int found_seen = 0;
  int slip_seen = 0;
  int model_slips = 0;
  int most_slips = 0;
  int pilot_errors_seen = 0;
  int step_seen = 0;
  int lost_seen = 0;

  // Sign bits of the transmitted symbol at stream index n
  function automatic int tx_signs(input int pol, input longint n, output int payload);
    int pos;
    pos = int'(((n - sf_start) % SF_LEN + SF_LEN) % SF_LEN);
    payload = 0;
    if (!frame_on) begin
      payload = 1;
      return int'($urandom_range(3, 0));
    end
    if (pos < SYNC_LEN) return msl_channel_sync_symbol(pol, pos);
    if (pos % SUB_LEN == 0) return msl_channel_pilot_symbol(pol, pos / SUB_LEN);
    payload = 1;
    return int'($urandom_range(3, 0));
  endfunction

  function automatic int grid_of(input int fmt);
    case (fmt)
      0: return GRID_QPSK;
      1: return GRID_QAM16;
      2: return GRID_QAM32;
      default: return GRID_QAM64;
    endcase
  endfunction

  // Pilot and sync coordinate of each format in grid units
  function automatic int pilot_of(input int fmt);
    case (fmt)
      0: return 1;
      1: return 3;
      2: return 3;
      default: return 5;
    endcase
  endfunction

  // One received component from a sign bit, a grid coordinate and noise
  function automatic int level_of(input int negative, input int magnitude);
    int v;
    v = magnitude * grid_of(format) + int'($urandom_range(2 * noise, 0)) - noise;
    return negative ? -v : v;
  endfunction

  // Rotate by j^q
  task automatic turn(inout int re, inout int im, input int q);
    int t;
    for (int i = 0; i < (q & 3); i++) begin
      t  = re;
      re = -im;
      im = t;
    end
  endtask

  // Sum of the queued steps at or before stream index n
  function automatic int queued_turn(input int pol, input longint n);
    int total = 0;
    for (int i = 0; i < step_at[pol].size(); i++) begin
      if (n >= step_at[pol][i]) total += step_turn[pol][i];
    end
    return total;
  endfunction

  // Build the next input block
  task automatic make_block();
    int payload;
    int signs;
    int mag_i;
    int mag_q;
    int re;
    int im;
    int q;
    longint n;
    int sym[2][2*P];

    // Switch the format at the commit block
    if (block_count == switch_block) begin
      format = switch_format;
      epoch  = 1 - epoch;
    end

    for (int lane = 0; lane < P; lane++) begin
      n = block_count * P + lane + timing_shift;
      for (int pol = 0; pol < 2; pol++) begin
        signs = tx_signs(pol, n, payload);
        tx_hist[pol][block_count%HIST_BLOCKS][lane] = signs;
        if (payload) begin
          // Draw the 32QAM corners again, they are not in the constellation
          do begin
            mag_i = 1 + 2 * int'($urandom_range(format, 0));
            mag_q = 1 + 2 * int'($urandom_range(format, 0));
          end while (format == 2 && mag_i == 5 && mag_q == 5);
        end else begin
          mag_i = pilot_of(format);
          mag_q = pilot_of(format);
        end
        re = level_of(signs & 1, mag_i);
        im = level_of((signs >> 1) & 1, mag_q);
        q = (pol == 0) ? quad_x : quad_y;
        if (slip_at >= 0 && n >= slip_at && pol == slip_pol) q = q + 1;
        q = q + queued_turn(pol, n);
        turn(re, im, q);
        sym[pol][2*lane] = re;
        sym[pol][2*lane+1] = im;
      end
    end
    for (int k = 0; k < 2 * P; k++) begin
      in_x[k] = swap ? sym[1][k] : sym[0][k];
      in_y[k] = swap ? sym[0][k] : sym[1][k];
      cpr_x[k*W_SYM+:W_SYM] = in_x[k][W_SYM-1:0];
      cpr_y[k*W_SYM+:W_SYM] = in_y[k][W_SYM-1:0];
    end
    cpr_tag = '0;
    cpr_tag[TAG_VALID] = 1'b1;
    cpr_tag[TAG_EPOCH] = epoch[0];
    cpr_tag[TAG_COMMIT] = (block_count == switch_block);
    if (aligned) begin
      cpr_tag[TAG_ALIGNED] = 1'b1;
      cpr_tag[TAG_BIDX_LSB+:W_BIDX] =
          W_BIDX'(((block_count - sf_start / P) % BLOCKS_PER_SF + BLOCKS_PER_SF) % BLOCKS_PER_SF);
      cpr_tag[TAG_SFS] = (cpr_tag[TAG_BIDX_LSB+:W_BIDX] == 0);
    end else begin
      cpr_tag[TAG_BIDX_LSB+:W_BIDX] = W_BIDX'((block_count + tag_base) % BLOCKS_PER_SF);
    end
    tag_hist[block_count%HIST_BLOCKS] = int'(cpr_tag);
    block_count++;
  endtask

  function automatic int field(input logic [W_SYM_BUS-1:0] bus, input int index);
    return int'($signed(bus[index*W_SYM+:W_SYM]));
  endfunction

  task automatic mismatch(input string what, input int seen, input int want);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s is %0d, model %0d", cycle, what, seen, want);
  endtask

  logic [W_SYM_BUS-1:0] want_x;
  logic [W_SYM_BUS-1:0] want_y;

  task automatic report_symbols();
    for (int k = 0; k < 2 * P; k++) begin
      if (field(frm_x, k) != exp_x[k]) mismatch($sformatf("frm_x[%0d]", k), field(frm_x, k), exp_x[k]);
      if (field(frm_y, k) != exp_y[k]) mismatch($sformatf("frm_y[%0d]", k), field(frm_y, k), exp_y[k]);
    end
  endtask

  // Compare every output with the model
  task automatic compare();
    if (cycle == 0) return;
    checks++;
    if (frm_tag != W_TAG'(exp_tag)) mismatch("frm_tag", int'(frm_tag), exp_tag);
    if (frm_found != exp_found[0]) mismatch("frm_found", frm_found, exp_found);
    if (frm_offset != W_LANE'(exp_offset)) mismatch("frm_offset", int'(frm_offset), exp_offset);
    if (frm_sf_bidx != W_BIDX'(exp_sf_bidx))
      mismatch("frm_sf_bidx", int'(frm_sf_bidx), exp_sf_bidx);
    if (frm_swap != exp_swap[0]) mismatch("frm_swap", frm_swap, exp_swap);
    if (frm_locked != exp_locked[0]) mismatch("frm_locked", frm_locked, exp_locked);
    if (frm_lost != exp_lost[0]) mismatch("frm_lost", frm_lost, exp_lost);
    if (int'(frm_slip_count) != exp_slip_count)
      mismatch("frm_slip_count", int'(frm_slip_count), exp_slip_count);
    if (frm_align_step != exp_align_step[0])
      mismatch("frm_align_step", frm_align_step, exp_align_step);
    if (frm_align_dir != exp_align_dir[0]) mismatch("frm_align_dir", frm_align_dir, exp_align_dir);
    if (frm_pilot_err != W_PERR'(exp_pilot_err))
      mismatch("frm_pilot_err", int'(frm_pilot_err), exp_pilot_err);
    if (frm_pilot_valid != exp_pilot_valid[0])
      mismatch("frm_pilot_valid", frm_pilot_valid, exp_pilot_valid);
    if (frm_tag[TAG_VALID]) begin
      for (int k = 0; k < 2 * P; k++) begin
        want_x[k*W_SYM+:W_SYM] = exp_x[k][W_SYM-1:0];
        want_y[k*W_SYM+:W_SYM] = exp_y[k][W_SYM-1:0];
      end
      if (frm_x != want_x || frm_y != want_y) report_symbols();
    end
  endtask

  // Stream indices from a queued step up to the next pilot, which the pilots cannot correct
  function automatic bit in_slip_gap(input int pol, input longint n);
    for (int i = 0; i < step_at[pol].size(); i++) begin
      if (n >= step_at[pol][i] && n < (step_at[pol][i] + SUB_LEN - 1) / SUB_LEN * SUB_LEN)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sign bits of the corrected symbols against the symbols sent, outside the slip gaps
  task automatic check_signs();
    longint out_block;
    longint n;
    int slot;
    int seen;
    out_block = block_count - 1 - L_FRM;
    if (!sign_check || out_block < 0 || !frm_tag[TAG_ALIGNED]) return;
    slot = int'(out_block % HIST_BLOCKS);
    if (frm_tag != W_TAG'(tag_hist[slot])) begin
      mismatch("frm_tag against the block sent", int'(frm_tag), tag_hist[slot]);
      return;
    end
    for (int lane = 0; lane < P; lane++) begin
      n = out_block * P + lane;
      for (int pol = 0; pol < 2; pol++) begin
        if (!in_slip_gap(pol, n)) begin
          if (pol == 0) seen = {frm_x[(2*lane+2)*W_SYM-1], frm_x[(2*lane+1)*W_SYM-1]};
          else seen = {frm_y[(2*lane+2)*W_SYM-1], frm_y[(2*lane+1)*W_SYM-1]};
          signs_checked++;
          if (seen != tx_hist[pol][slot][lane]) begin
            sign_errors++;
            if (sign_errors <= 10)
              $display("cycle %0d: symbol %0d of polarization %0d has signs %0d, sent %0d", cycle,
                       n, pol, seen, tx_hist[pol][slot][lane]);
          end
        end
      end
    end
  endtask

  // Drive, step the model and compare once per clock
  initial begin
    model = msl_frame_model_new(P);
    #1;
    forever begin
      rst_n = !reset_request;
      seq_frm_search = search_request;
      make_block();
      msl_frame_model_step(model, int'(rst_n), in_x, in_y, int'(cpr_tag), int'(seq_frm_search),
                           int'(reg_frm_loss_n), exp_x, exp_y, exp_tag, exp_found, exp_offset,
                           exp_sf_bidx, exp_swap, exp_locked, exp_lost, exp_slip_count,
                           exp_align_step, exp_align_dir, exp_pilot_err, exp_pilot_valid);
      // Let an asynchronous reset settle before looking at the outputs
      #1;
      compare();
      check_signs();
      if (frm_found) found_seen++;

      // Skip the first cycle, where the output flops still hold their random start values
      if (cycle != 0) begin
        slip_seen += int'(frm_slip_count);
        model_slips += exp_slip_count;
        if (int'(frm_slip_count) > most_slips) most_slips = int'(frm_slip_count);
        if (frm_pilot_valid && frm_pilot_err != 0) pilot_errors_seen++;
      end
      if (frm_align_step) step_seen++;
      if (frm_lost) lost_seen++;
      @(posedge clk);
      #1;
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("TEST FAILED: watchdog");
        $fatal(1, "watchdog");
      end
    end
  end

  // Pilot sums recomputed from the ports, 8 cycles after the block arrived
  localparam int PEVM_DELAY = 8;
  localparam int PEVM_FIXED_DELAY = PEVM_DELAY - L_FRM;
  logic [W_SYM_BUS-1:0] pevm_in[2][16];
  logic [W_SYM_BUS-1:0] pevm_out[2][16];
  logic [W_TAG-1:0] pevm_tag[16];
  logic pevm_clean[16];
  longint pevm_cycle = 0;
  longint pevm_since_reset = 0;
  int pevm_checked = 0;
  int pevm_negative = 0;
  int pevm_dropped = 0;

  always @(posedge clk) begin
    int slot, back, fixed_slot, bits, raw_re, raw_im, fixed_re, fixed_im;
    longint want_corr[2], want_pow[2];
    slot = int'(pevm_cycle % 16);
    pevm_in[0][slot] = cpr_x;
    pevm_in[1][slot] = cpr_y;
    pevm_tag[slot] = cpr_tag;
    pevm_out[0][slot] = frm_x;
    pevm_out[1][slot] = frm_y;
    pevm_clean[slot] = (frm_pilot_err == 0);
    if (rst_n && pevm_since_reset > PEVM_DELAY + 2 && pevm_tag[int'((pevm_cycle - PEVM_DELAY) % 16)][TAG_ALIGNED] &&
        !pevm_clean[int'((pevm_cycle - PEVM_FIXED_DELAY) % 16)])
      pevm_dropped++;
    if (rst_n && pevm_since_reset > PEVM_DELAY + 2) begin
      back = int'((pevm_cycle - PEVM_DELAY) % 16);
      fixed_slot = int'((pevm_cycle - PEVM_FIXED_DELAY) % 16);
      if (frm_pevm_valid !== (pevm_tag[back][TAG_ALIGNED] && pevm_clean[fixed_slot])) begin
        errors++;
        $display("cycle %0d: frm_pevm_valid %0b, block tag says %0b, pilot errors %0b", cycle,
                 frm_pevm_valid, pevm_tag[back][TAG_ALIGNED], !pevm_clean[fixed_slot]);
      end else if (frm_pevm_valid) begin
        for (int pol = 0; pol < 2; pol++) begin
          want_corr[pol] = 0;
          want_pow[pol] = 0;
          for (int sub = 0; sub < SUB_BLOCKS; sub++) begin
            bits = msl_channel_pilot_symbol(pol, int'(pevm_tag[back][TAG_BIDX_LSB+:W_BIDX]) *
                                                 SUB_BLOCKS + sub);
            raw_re = field(pevm_in[pol][back], 2 * SUB_LEN * sub);
            raw_im = field(pevm_in[pol][back], 2 * SUB_LEN * sub + 1);
            fixed_re = field(pevm_out[pol][fixed_slot], 2 * SUB_LEN * sub);
            fixed_im = field(pevm_out[pol][fixed_slot], 2 * SUB_LEN * sub + 1);
            want_pow[pol] += raw_re * raw_re + raw_im * raw_im;
            want_corr[pol] += ((bits & 1) ? -fixed_re : fixed_re) + ((bits & 2) ? -fixed_im : fixed_im);
          end
        end
        pevm_checked++;
        if (want_corr[0] < 0) pevm_negative++;
        if (longint'($signed(frm_pevm_corr_x)) != want_corr[0] ||
            longint'($signed(frm_pevm_corr_y)) != want_corr[1] ||
            longint'(frm_pevm_pow_x) != want_pow[0] || longint'(frm_pevm_pow_y) != want_pow[1]) begin
          errors++;
          $display("cycle %0d: pilot sums %0d %0d %0d %0d, expected %0d %0d %0d %0d", cycle,
                   $signed(frm_pevm_corr_x), $signed(frm_pevm_corr_y), frm_pevm_pow_x,
                   frm_pevm_pow_y, want_corr[0], want_corr[1], want_pow[0], want_pow[1]);
        end
      end
    end
    pevm_cycle++;
    pevm_since_reset = rst_n ? pevm_since_reset + 1 : 0;
  end

  final $display("%0d pilot sums checked, %0d with a negative X correlation, %0d blocks left out",
                 pevm_checked, pevm_negative, pevm_dropped);

  // Wait for the next clock and step clear of the edge, so the driver takes any change next
  task automatic tick();
    @(posedge clk);
    #3;
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("cycle %0d: check failed: %s", cycle, what);
    end
  endtask

  // Run blocks until the next superframe starts on lane 0 of the stream
  task automatic to_superframe();
    while (((block_count * P - sf_start) % SF_LEN + SF_LEN) % SF_LEN != 0) tick();
  endtask

  // Search, then align the stream the way the sequencer would
  task automatic acquire(input int offset, input int qx, input int qy, input int swapped);
    int start_found;
    int want_bidx;
    aligned = 0;
    timing_shift = 0;
    slip_at = -1;
    quad_x = qx;
    quad_y = qy;
    swap = swapped;
    tag_base = int'($urandom_range(BLOCKS_PER_SF - 1, 0));
    sf_start = int'((block_count + 2) * P + offset);
    search_request = 1'b0;
    repeat (2) tick();
    search_request = 1'b1;
    start_found = found_seen;
    for (int b = 0; b < 4 * BLOCKS_PER_SF && found_seen == start_found; b++) tick();
    expect_true(found_seen > start_found, "frm_found within four superframes");
    want_bidx = (offset % P + SYNC_LEN - 1) / P;
    $display("offset %0d quadrants %0d/%0d swap %0d: found lane %0d bidx %0d swap %0d", offset,
             qx, qy, swapped, frm_offset, frm_sf_bidx, frm_swap);
    expect_true(int'(frm_offset) == offset % P, "frm_offset is the lane of sync symbol 0");
    expect_true(int'(frm_sf_bidx) == want_bidx, "frm_sf_bidx counts the blocks back to sync symbol 0");
    expect_true(frm_swap == 1'(swapped), "frm_swap");
    search_request = 1'b0;
    repeat (3) tick();

    // Realign to lane 0 and undo the swap
    sf_start = int'((block_count + 3) * P);
    swap = 0;
    aligned = 1;
    to_superframe();
    for (int b = 0; b < 2 * BLOCKS_PER_SF && !frm_locked; b++) tick();
    expect_true(frm_locked, "frm_locked after alignment");
  endtask

  int offsets[$];
  int start_slips;
  int start_steps;
  int start_lost;
  longint slip_block;

  // Acquisition, single slips, timing slips, loss of frame and reset
  task automatic run_all();
    // Lane offset classes of the sync word
    offsets = '{0, 1, P / 2, P - 1, (SYNC_LEN - 1) % P, SYNC_LEN % P, int'($urandom_range(P - 1, 0))};
    if (P > SYNC_LEN) offsets.push_back(P - SYNC_LEN);
    if (P > SYNC_LEN) offsets.push_back(P - SYNC_LEN + 1);
    for (int c = 0; c < offsets.size(); c++) begin
      acquire(offsets[c], c % 4, (c / 4 + c) % 4, c % 2);
      $display("case %0d done, errors %0d", c, errors);
    end
    for (int q = 0; q < 4; q++) acquire(int'($urandom_range(P - 1, 0)), q, 3 - q, q / 2);

    // Cycle slip on X, then on Y
    for (int pol = 0; pol < 2; pol++) begin
      start_slips = slip_seen;
      slip_pol = pol;
      slip_block = block_count + 5;
      slip_at = slip_block * P + int'($urandom_range(P - 1, 0));
      for (int b = 0; b < 20; b++) tick();
      expect_true(slip_seen == start_slips + 1, "one correction counted per cycle slip");
      for (int b = 0; b < BLOCKS_PER_SF; b++) begin
        tick();
        expect_true(!frm_pilot_valid || frm_pilot_err == 0, "no pilot errors after the slip");
      end
      if (pol == 0) quad_x = quad_x + 1;
      else quad_y = quad_y + 1;
      slip_at = -1;
      $display("slip on polarization %0d corrected, errors %0d", pol, errors);
    end

    // Timing slip one symbol each way
    for (int dir = 0; dir < 2; dir++) begin
      start_steps = step_seen;
      timing_shift = dir ? -1 : 1;
      for (int b = 0; b < 3 * BLOCKS_PER_SF && step_seen == start_steps; b++) tick();
      expect_true(step_seen == start_steps + 1, "frm_align_step after a timing slip");
      expect_true(frm_align_dir == 1'(dir), "frm_align_dir");
      expect_true(!frm_locked, "frm_locked drops at the alignment step");
      $display("timing slip %0d: step seen, dir %0d", timing_shift, frm_align_dir);
      timing_shift = 0;
      for (int b = 0; b < 2 * BLOCKS_PER_SF && !frm_locked; b++) tick();
      expect_true(frm_locked, "frm_locked again after the step");
    end

    // Loss of frame
    start_lost = lost_seen;
    frame_on = 0;
    for (int b = 0; b < 4 * BLOCKS_PER_SF && lost_seen == start_lost; b++) tick();
    expect_true(lost_seen == start_lost + 1, "frm_lost after two missed sync words");
    expect_true(!frm_locked, "frm_locked low after loss");
    frame_on = 1;

    // Reset in mid-traffic, then search again
    reset_request = 1'b1;
    repeat (2) tick();
    reset_request = 1'b0;
    acquire(int'($urandom_range(P - 1, 0)), 1, 2, 1);
  endtask

  // Superframe block index of stream block b once aligned
  function automatic int stream_bidx(input longint b);
    return int'(((b - sf_start / P) % BLOCKS_PER_SF + BLOCKS_PER_SF) % BLOCKS_PER_SF);
  endfunction

  // First block at least lead blocks ahead whose pilot periods hold no sync symbol
  function automatic longint quiet_block(input int lead);
    longint b;
    b = block_count + lead;
    while (stream_bidx(b) * P < SYNC_LEN + SUB_LEN) b++;
    return b;
  endfunction

  // Queue a quadrant step from stream index n on
  task automatic add_slip(input int pol, input longint n, input int amount);
    step_at[pol].push_back(n);
    step_turn[pol].push_back(amount);
  endtask

  function automatic longint last_slip();
    longint last = 0;
    for (int pol = 0; pol < 2; pol++) begin
      for (int i = 0; i < step_at[pol].size(); i++) begin
        if (step_at[pol][i] > last) last = step_at[pol][i];
      end
    end
    return last;
  endfunction

  // Run past the queued steps, fold them into the quadrants and check the round.
  // want is the count the pilots must give, or -1 where only the model decides.
  task automatic finish_round(input string name, input int want, input bit clean);
    int dut_start;
    int model_start;
    int errors_start;
    int settled_start;
    int signs_start;
    int dut_count;
    int model_count;
    int net;
    longint done_block;
    dut_start = slip_seen;
    model_start = model_slips;
    errors_start = pilot_errors_seen;
    signs_start = sign_errors;
    sign_check = clean;

    // Wait until every pilot that votes on the steps has left the unit
    done_block = last_slip() / P + 3;
    while (block_count <= done_block) tick();
    repeat (L_FRM + 2) tick();

    // Fold the steps into the fixed quadrants
    for (int pol = 0; pol < 2; pol++) begin
      net = 0;
      for (int i = 0; i < step_turn[pol].size(); i++) net += step_turn[pol][i];
      if (pol == 0) quad_x = (quad_x + net) & 3;
      else quad_y = (quad_y + net) & 3;
      step_at[pol].delete();
      step_turn[pol].delete();
    end

    // Check the pilots once the corrections are through
    settled_start = pilot_errors_seen;
    repeat (8) tick();
    dut_count = slip_seen - dut_start;
    model_count = model_slips - model_start;
    $display("%s: %0d corrections counted, model %0d, expected %0d, errors %0d", name, dut_count,
             model_count, want, errors);
    expect_true(dut_count == model_count, "slip count equals the model over the round");
    if (want >= 0) expect_true(dut_count == want, "one correction per isolated slip");
    if (clean) expect_true(pilot_errors_seen == errors_start, "no pilot error in the round");
    expect_true(pilot_errors_seen == settled_start, "no pilot error after the corrections");
    expect_true(frm_locked, "frm_locked through the round");
    expect_true(sign_errors == signs_start, "every symbol right from the first pilot after a slip");
    sign_check = 1'b0;
  endtask

  // Several slips per block, in X and in Y
  task automatic run_slips();
    longint b;
    int amount;
    int steps;
    int most_isolated;
    acquire(int'($urandom_range(P - 1, 0)), 1, 3, 0);

    // X and Y in the same pilot period
    b = quiet_block(4);
    add_slip(0, b * P + 1 + int'($urandom_range(30, 0)), 1);
    add_slip(1, b * P + 1 + int'($urandom_range(30, 0)), 3);
    finish_round("X and Y in one pilot period", 2, 1);

    // X and Y in every other pilot period of one block
    b = quiet_block(4);
    for (int j = 0; j < SUB_BLOCKS; j += 2) begin
      for (int pol = 0; pol < 2; pol++) begin
        add_slip(pol, b * P + SUB_LEN * j + 1 + int'($urandom_range(30, 0)),
                 int'($urandom_range(3, 1)));
      end
    end
    most_isolated = 2 * ((SUB_BLOCKS + 1) / 2);
    finish_round("X and Y in every other pilot period", most_isolated, 1);
    expect_true(most_slips >= most_isolated, "the corrections of one block in one count");

    // Two steps of one polarization in one block, where the block has room for them
    if (SUB_BLOCKS >= 3) begin
      for (int pol = 0; pol < 2; pol++) begin
        b = quiet_block(4);
        add_slip(pol, b * P + 1 + int'($urandom_range(30, 0)), int'($urandom_range(3, 1)));
        add_slip(pol, b * P + 2 * SUB_LEN + 1 + int'($urandom_range(30, 0)),
                 int'($urandom_range(3, 1)));
        finish_round($sformatf("polarization %0d in pilot periods 0 and 2", pol), 2, 1);
      end
    end

    // Two steps in one pilot period, X turning by a half and Y cancelling
    b = quiet_block(4);
    amount = $urandom_range(1, 0) ? 1 : 3;
    add_slip(0, b * P + 1 + int'($urandom_range(14, 0)), amount);
    add_slip(0, b * P + 16 + int'($urandom_range(15, 0)), amount);
    add_slip(1, b * P + 1 + int'($urandom_range(14, 0)), amount);
    add_slip(1, b * P + 16 + int'($urandom_range(15, 0)), 4 - amount);
    finish_round("two steps in one pilot period", 1, 1);

    // Steps in neighbouring pilot periods, which the vote cannot take one by one
    b = quiet_block(4);
    for (int pol = 0; pol < 2; pol++) begin
      add_slip(pol, b * P + 1 + int'($urandom_range(30, 0)), 1);
      add_slip(pol, b * P + SUB_LEN + 1 + int'($urandom_range(30, 0)), 1);
    end
    finish_round("neighbouring pilot periods", -1, 0);

    // Random steps anywhere in one block
    for (int r = 0; r < 8; r++) begin
      steps = $urandom_range(2 * SUB_BLOCKS + 2, 2);
      b = quiet_block(4);
      for (int k = 0; k < steps; k++) begin
        add_slip($urandom_range(1, 0), b * P + int'($urandom_range(P - 1, 0)),
                 int'($urandom_range(3, 1)));
      end
      finish_round($sformatf("random round %0d with %0d steps", r, steps), -1, 0);
    end
    $display("largest count in one block %0d, %0d corrections in all", most_slips, slip_seen);
  endtask

  // Format switches at a superframe start, each with a slip in the same superframe
  task automatic run_switch();
    int slip_offsets[$];
    longint start;
    int next_format;
    int pol;
    acquire(int'($urandom_range(P - 1, 0)), 2, 1, 0);

    // Just before the switch, in the sync word, after it, mid-superframe, last period, on it
    slip_offsets = '{
        -1 - int'($urandom_range(30, 0)),
        1 + int'($urandom_range(30, 0)),
        SYNC_LEN + 1 + int'($urandom_range(30, 0)),
        SF_LEN / 2 + 1 + int'($urandom_range(30, 0)),
        SF_LEN - SUB_LEN + 1 + int'($urandom_range(30, 0)),
        0
    };
    for (int c = 0; c < slip_offsets.size(); c++) begin
      next_format = format;
      do next_format = (next_format + 1) % 4; while (!FMT_SUPPORT[next_format]);
      start = block_count + 4;
      while (stream_bidx(start) != 0) start++;
      switch_block = start;
      switch_format = next_format;
      pol = c % 2;
      add_slip(pol, start * P + slip_offsets[c], int'($urandom_range(3, 1)));
      finish_round($sformatf("format %0d from symbol %0d, slip on %0d at symbol %0d", next_format,
                             start * P, pol, start * P + slip_offsets[c]), 1, 1);
      expect_true(format == next_format, "format switched");
    end
    $display("%0d symbol signs checked", signs_checked);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    process::self().srandom(seed);
    $display("tb_frame: P = %0d, test %s, seed %0d", P, test_name, seed);

    reset_request = 1'b1;
    repeat (4) tick();
    reset_request = 1'b0;
    repeat (3) tick();

    if (test_name == "slips") run_slips();
    else if (test_name == "switch") run_switch();
    else run_all();

    expect_true(pevm_checked > 0, "pilot sums of an aligned block checked");
    $display("%0d cycles compared, %0d mismatches", checks, errors);
    if (errors != 0) $display("TEST FAILED: %0d mismatches or failed checks", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
