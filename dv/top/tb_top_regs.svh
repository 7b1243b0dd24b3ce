// Register and monitor test flows

import "DPI-C" function int tb_map_entries();
import "DPI-C" function string tb_map_name(input int i);
import "DPI-C" function int tb_map_offset(input int i);
import "DPI-C" function int tb_map_kind(input int i);
import "DPI-C" function int tb_map_reset(input int i);
import "DPI-C" function int tb_map_mask(input int i);
import "DPI-C" function int tb_map_shadow(input int i);
import "DPI-C" function int tb_map_addr(input string name);
import "DPI-C" function int tb_map_find(input int offset);
import "DPI-C" function int tb_map_const(input string name);
import "DPI-C" function real tb_evm_snr_db(input int ref_lo, input int ref_hi, input int err_lo,
                                           input int err_hi);
import "DPI-C" function real tb_evm_ideal_snr_db(input int format, input int p, input int lanes,
                                                 input real esn0_db);
import "DPI-C" function real tb_pevm_esn0_db(input int format, input int num, input int corr_lo,
                                             input int corr_hi, input int pow_lo, input int pow_hi,
                                             input int hi_shift);

localparam int MAP_RW = 0;
localparam int MAP_RO = 1;
localparam int MAP_COMMAND = 3;
localparam int MAP_LIVE = 32'hFFFF_FFFF;
localparam int DP_BIDX = BLOCKS_PER_SF / 2;
localparam int EQ_TAP_COUNT = 4 * EQ_TAPS;
localparam int EVM_INTERVAL = 2048 * 32 / P;
localparam int PEVM_WORDS = 7;
localparam int SETTLE_CYCLES = 512;
localparam int FLUSH_CYCLES = 400;
localparam int PILOT_ERROR_EVERY = 8;
localparam int ALIGN_TIMEOUT = 200;

// Pilot-aided SNR tolerance against the channel Es/N0, judged where theory gives a BER of 1e-4
// to 1e-2, with the format's penalty budget allowed below
localparam real SNR_ABOVE_DB = 0.5;
localparam real SNR_SPREAD_DB = 0.5;

// Results of the register and monitor flows
int     check_failures = 0;
longint last_key = 0;
int     apb_mismatches_seen = 0;
int     model_rdata = 0;

// Print irq and the model's irq as they change
bit     irq_trace = 1'b0;

// Reset input released in the setup cycle of the next timed transfer (1 rst_n, 2 apb_rst_n)
int     release_at_setup = 0;

// One-symbol delay of the ADC lanes, applied at the falling edge
bit     shift_symbol = 1'b0;
longint sat_driven[4] = '{0, 0, 0, 0};
logic [W_ADC_BUS-1:0] shift_prev[4];

// Running totals of the model's frame events, entry 0 in cycle sums_first_cycle
longint sums_first_cycle = -1;
longint pilot_err_sum[$];
longint pilot_cnt_sum[$];
longint slip_sum[$];

// The model's probes give the port values of the cycle before the last rising edge, which
// the totals rely on
longint probe_lag_errors = 0;
logic   frame_valid_before = 1'b0;
int     frame_errors_before = 0;

// EVM outputs of the model's CPR, four words per valid block
longint evm_history[$];
longint evm_cycles[$];

// Reset port rule, checked in the flows that reset one group alone
bit     reset_port_check = 1'b0;
int     core_low_edges = 0;
int     core_release_edges = 0;
int     bus_low_edges = 0;

// Record one failed check and carry on
task automatic expect_that(input bit ok, input string what);
  if (ok) return;
  check_failures++;
  $display("[%0d] check failed: %s", cycle, what);
endtask

function automatic int map_offset_of(input string name);
  int offset = tb_map_addr(name);
  if (offset < 0) $fatal(1, "register %s is not in the header", name);
  return offset;
endfunction

function automatic int map_value(input string name);
  int value = tb_map_const(name);
  if (value < 0) $fatal(1, "constant %s is not in the header", name);
  return value;
endfunction

// Writable bits of a register in this build
function automatic int build_mask(input int index);
  string name = tb_map_name(index);
  int mask = tb_map_mask(index);
  if (name == "TIM_DELAY") mask &= (1 << W_TDLY) - 1;
  if (name == "CD_ADDR") mask = (mask & map_value("CD_BANK_MASK")) | ((1 << LOG2_NFFT) - 1);
  return mask;
endfunction

function automatic int build_word();
  return P << map_value("BUILD_P_SHIFT") | EQ_TAPS << map_value("BUILD_EQ_TAPS_SHIFT") |
      CPR_W << map_value("BUILD_CPR_W_SHIFT") |
      int'(FMT_SUPPORT) << map_value("BUILD_FMT_SUPPORT_SHIFT");
endfunction

// One APB transfer whose setup cycle is cycle `at` (or the next one when at is negative)
task automatic apb_timed(input longint at, input bit write, input int addr, input int data,
                         input logic [3:0] strb, output int rdata, output bit err);
  @(negedge clk);
  while (at >= 0 && cycle < at) @(negedge clk);
  if (at >= 0 && cycle != at) begin
    check_failures++;
    $display("[%0d] transfer planned for cycle %0d started late", cycle, at);
  end
  last_key = cycle;
  if (release_at_setup == 1) rst_n = 1'b1;
  if (release_at_setup == 2) apb_rst_n = 1'b1;
  release_at_setup = 0;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr[W_PADDR-1:0];
  pwdata = data;
  pstrb = write ? strb : 4'h0;
  pprot = 3'b000;
  @(negedge clk);
  penable = 1'b1;
  do @(posedge clk); while (!pready);
  rdata = prdata;
  err = pslverr;
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  if (apb_mismatches != apb_mismatches_seen)
    $display("[%0d] the APB mismatch above was a %s of %h set up in cycle %0d", cycle,
             write ? "write" : "read", addr, last_key);
  apb_mismatches_seen = apb_mismatches;
endtask

// Transfers with an expected outcome
task automatic write_expect(input int addr, input int data, input bit expect_error,
                            input string what);
  int rdata;
  bit err;
  apb_timed(-1, 1'b1, addr, data, 4'hf, rdata, err);
  expect_that(err == expect_error,
              $sformatf("%s: write of %h to %h ended with PSLVERR %0d", what, data, addr, err));
endtask

task automatic read_expect(input int addr, input int value, input string what);
  int rdata;
  bit err;
  apb_timed(-1, 1'b0, addr, 0, 4'h0, rdata, err);
  expect_that(!err && rdata == value,
              $sformatf("%s: read of %h gave %h (PSLVERR %0d), %h expected", what, addr, rdata,
                        err, value));
endtask

task automatic read_value(input int addr, output int value);
  bit err;
  apb_timed(-1, 1'b0, addr, 0, 4'h0, value, err);
  expect_that(!err, $sformatf("read of %h ended with PSLVERR", addr));
endtask

function automatic int refuse_code(input int status);
  return (status & map_value("STATUS_REFUSE_MASK")) >> map_value("STATUS_REFUSE_SHIFT");
endfunction

// Delay the lanes by one symbol when asked, and count the blocks with a full-scale code
always @(negedge clk) begin
  if (channel_on) begin
    logic [W_ADC_BUS-1:0] lane[4];
    lane[0] = adc_xi;
    lane[1] = adc_xq;
    lane[2] = adc_yi;
    lane[3] = adc_yq;

    // Delay every lane by two samples
    for (int l = 0; l < 4; l++) begin
      logic [W_ADC_BUS-1:0] delayed;
      delayed = {lane[l][W_ADC_BUS-2*W_ADC-1:0], shift_prev[l][W_ADC_BUS-1-:2*W_ADC]};
      shift_prev[l] = lane[l];
      if (shift_symbol) lane[l] = delayed;
    end

    adc_xi = lane[0];
    adc_xq = lane[1];
    adc_yi = lane[2];
    adc_yq = lane[3];

    // Count the blocks with a full-scale code that the receiver will see
    if (adc_valid && rst_n) begin
      for (int l = 0; l < 4; l++) begin
        for (int k = 0; k < S; k++) begin
          int code;
          code = $signed(lane[l][k*W_ADC+:W_ADC]);
          if (code == 127 || code == -128) begin
            sat_driven[l]++;
            break;
          end
        end
      end
    end
  end
end

// Total the model's frame and EVM outputs in every cycle
always @(negedge clk) begin
  if (model != null && probe_on) begin
    int values[PROBE_MAX];
    longint last_err, last_cnt, last_slip;
    if (sums_first_cycle < 0) sums_first_cycle = cycle;
    last_err = pilot_err_sum.size() > 0 ? pilot_err_sum[$] : 0;
    last_cnt = pilot_cnt_sum.size() > 0 ? pilot_cnt_sum[$] : 0;
    last_slip = slip_sum.size() > 0 ? slip_sum[$] : 0;
    void'(msl_rx_model_probe(model, F_FRM_X + 2, values));
    if (!history_unknown && (values[11] != int'(frame_valid_before) ||
                             values[10] != frame_errors_before))
      probe_lag_errors++;
    frame_valid_before = u_dut.frm_pilot_valid;
    frame_errors_before = int'(u_dut.frm_pilot_err);
    pilot_err_sum.push_back(last_err + (values[11] != 0 ? longint'(values[10]) : 0));
    pilot_cnt_sum.push_back(last_cnt + (values[11] != 0 ? 1 : 0));
    slip_sum.push_back(last_slip + longint'(values[7]));
    void'(msl_rx_model_probe(model, F_CPR_EVM, values));
    if (values[0] != 0) begin
      for (int k = 0; k < 4; k++) evm_history.push_back(longint'(unsigned'(values[1+k])));
      evm_cycles.push_back(cycle - 1);
      while (evm_cycles.size() > 4 * EVM_INTERVAL) begin
        void'(evm_cycles.pop_front());
        repeat (4) void'(evm_history.pop_front());
      end
    end
  end
end

// Response data of the model for the last completed transfer
always @(negedge clk) begin
  static logic pready_before = 1'b0;
  if (pready_before) model_rdata = exp_prdata;
  pready_before = pready;
end

// Trace irq against the model while asked
always @(negedge clk) begin
  static logic irq_before = 1'b0;
  static int exp_before = 0;
  if (irq_trace && (irq !== irq_before || exp_irq != exp_before))
    $display("[%0d] irq %0d in this cycle, model irq %0d in the cycle before", cycle, irq,
             exp_irq);
  irq_before = irq;
  exp_before = exp_irq;
end

// Drop the totals of cycles before base
task automatic events_from(input longint base);
  while (sums_first_cycle >= 0 && sums_first_cycle < base - 4 && slip_sum.size() > 1) begin
    void'(pilot_err_sum.pop_front());
    void'(pilot_cnt_sum.pop_front());
    void'(slip_sum.pop_front());
    sums_first_cycle++;
  end
endtask

// Model events on the frame ports in cycles first to last
function automatic longint events_between(ref longint sums[$], input longint first,
                                          input longint last);
  longint upper = last - sums_first_cycle;
  longint lower = first - 1 - sums_first_cycle;
  if (sums_first_cycle < 0 || lower < 0 || upper >= sums.size()) return -1;
  return sums[upper] - sums[lower];
endfunction

// No transfer while the logic behind a port is in reset
always @(posedge clk) begin
  core_low_edges <= rst_n ? 0 : core_low_edges + 1;
  bus_low_edges <= apb_rst_n ? 0 : bus_low_edges + 1;
  if (!rst_n) core_release_edges <= 4;
  else if (core_release_edges > 0) core_release_edges <= core_release_edges - 1;
end

always @(negedge clk) begin
  if (reset_port_check || test_name == "reset_core" || test_name == "reset_bus" ||
      test_name == "backpressure") begin
    if ((core_low_edges >= 4 || (core_low_edges == 0 && core_release_edges > 0)) && m_axis_tvalid)
      finish(1'b0, $sformatf("TVALID high while the core group is in reset (cycle %0d)", cycle));
    if (bus_low_edges >= 4 && pready)
      finish(1'b0, $sformatf("PREADY high while the bus group is in reset (cycle %0d)", cycle));
  end
end

// Every register of the header map before the receiver starts
task automatic map_sweep();
  int rdata, mask, earlier;
  bit err;
  int entries = tb_map_entries();
  $display("[%0d] register sweep over %0d header entries", cycle, entries);

  // Reset values and read errors
  for (int i = 0; i < entries; i++) begin
    int offset = tb_map_offset(i);
    int reset_value = tb_map_reset(i);
    string name = tb_map_name(i);
    apb_timed(-1, 1'b0, offset, 0, 4'h0, rdata, err);
    expect_that(!err, {name, " read ended with PSLVERR"});
    if (name == "BUILD") expect_that(rdata == build_word(), $sformatf("BUILD reads %h", rdata));
    else if (reset_value != MAP_LIVE)
      expect_that(rdata == reset_value,
                  $sformatf("%s reads %h after reset, %h expected", name, rdata, reset_value));
    if (tb_map_shadow(i)) begin
      apb_timed(-1, 1'b0, offset + map_value("STG_OFFSET"), 0, 4'h0, rdata, err);
      expect_that(!err && rdata == reset_value, $sformatf("staging copy of %s reads %h after reset",
                                                name, rdata));
    end
  end

  // Writable bits, byte strobes and read-only refusals
  for (int i = 0; i < entries; i++) begin
    int offset = tb_map_offset(i);
    int kind = tb_map_kind(i);
    string name = tb_map_name(i);
    mask = build_mask(i);
    if (kind == MAP_RW) begin
      int all_ones = -1;
      int reset_value = tb_map_reset(i);
      if (name == "CFG_MODE" && !FMT_SUPPORT[3]) begin
        all_ones &= ~map_value("FORMAT_MASK") | 2;
        write_expect(offset, map_value("FORMAT_QAM64"), 1'b1, "64QAM in a build without it");
        read_expect(offset, 0, "CFG_MODE after a refused format");
      end
      write_expect(offset, all_ones, 1'b0, name);
      read_expect(offset, all_ones & mask, {name, " all ones"});
      write_expect(offset, 0, 1'b0, name);
      read_expect(offset, 0, {name, " zero"});
      apb_timed(-1, 1'b1, offset, 32'h5AA5_C33C, 4'b0101, rdata, err);
      expect_that(!err, {name, " strobed write refused"});
      read_expect(offset, 32'h00A5_003C & mask, {name, " bytes 0 and 2 only"});
      apb_timed(-1, 1'b1, offset, 32'hA55A_3CC3, 4'b1010, rdata, err);
      read_expect(offset, 32'hA5A5_3C3C & mask, {name, " bytes 1 and 3 added"});
      if (tb_map_shadow(i))
        read_expect(offset + map_value("STG_OFFSET"), reset_value,
                    {name, " staging copy before a commit"});
      write_expect(offset, reset_value, 1'b0, name);
    end else if (kind == MAP_RO) begin
      apb_timed(-1, 1'b0, offset, 0, 4'h0, earlier, err);
      write_expect(offset, -1, 1'b1, {name, " is read-only"});
      if (tb_map_reset(i) != MAP_LIVE) read_expect(offset, earlier, {name, " after a refused write"});
    end
  end

  // Staging copies are read-only
  for (int i = 0; i < entries; i++) begin
    if (tb_map_shadow(i)) begin
      int offset = tb_map_offset(i) + map_value("STG_OFFSET");
      write_expect(offset, -1, 1'b1, {tb_map_name(i), " staging copy is read-only"});
      read_expect(offset, tb_map_reset(i), {tb_map_name(i), " staging copy after a refused write"});
    end
  end

  // Write-only registers read as zero
  read_expect(map_offset_of("CMD"), 0, "CMD read");
  read_expect(map_offset_of("CD_DATA"), 0, "CD_DATA read");
  read_expect(map_offset_of("COMMIT_SF"), 0, "COMMIT_SF before any arm");

  // Commands in idle
  write_expect(map_offset_of("CMD"), 0, 1'b0, "CMD with no bit set");
  write_expect(map_offset_of("CMD"), map_value("CMD_CANCEL"), 1'b1, "CANCEL with nothing pending");
  write_expect(map_offset_of("CMD"), map_value("CMD_START") | map_value("CMD_STOP"), 1'b1,
               "START and STOP together");
  read_value(map_offset_of("SEQ_STATUS"), rdata);
  expect_that((rdata & map_value("STEP_MASK")) == 0, "STOP did not win over START");
  write_expect(map_offset_of("CMD"), map_value("CMD_STOP"), 1'b0, "STOP in idle");

  // Arm before the first lock
  write_expect(map_offset_of("COMMIT_SF"), 5, 1'b1, "arm before the first lock");
  read_value(map_offset_of("COMMIT_STATUS"), rdata);
  expect_that(refuse_code(rdata) == map_value("REFUSE_NO_LOCK"),
              $sformatf("refusal code %0d before the first lock", refuse_code(rdata)));
  read_expect(map_offset_of("COMMIT_SF"), 0, "COMMIT_SF after a refused arm");

  // Bank writes while idle, address increment and strobes
  write_expect(map_offset_of("CD_ADDR"), map_value("CD_BANK_MASK") | ((1 << LOG2_NFFT) - 1), 1'b0,
               "CD_ADDR");
  write_expect(map_offset_of("CD_DATA"), 32'h0001_0002, 1'b0, "CD_DATA to bank 1 in idle");
  read_expect(map_offset_of("CD_ADDR"), map_value("CD_BANK_MASK"), "CD_ADDR wraps after the last word");
  apb_timed(-1, 1'b1, map_offset_of("CD_DATA"), 0, 4'b0111, rdata, err);
  expect_that(err, "CD_DATA with three strobes accepted");
  read_expect(map_offset_of("CD_ADDR"), map_value("CD_BANK_MASK"), "CD_ADDR after a refused write");
  apb_timed(-1, 1'b1, map_offset_of("COMMIT_SF"), 7, 4'b0011, rdata, err);
  expect_that(err, "COMMIT_SF with two strobes accepted");
  write_expect(map_offset_of("CD_ADDR"), 0, 1'b0, "CD_ADDR");

  // Misaligned and unmapped words
  for (int k = 1; k < 4; k++) begin
    apb_timed(-1, 1'b0, map_offset_of("ID") + k, 0, 4'h0, rdata, err);
    expect_that(err && rdata == 0, $sformatf("misaligned read at %0d served", k));
    apb_timed(-1, 1'b1, map_offset_of("CFG_DMP_SCALE") + k, -1, 4'hf, rdata, err);
    expect_that(err, $sformatf("misaligned write at %0d accepted", k));
  end
  read_expect(map_offset_of("CFG_DMP_SCALE"), 0, "CFG_DMP_SCALE after misaligned writes");
  // Take the words next to a mapped register and one word in 16 elsewhere, because the unit
  // testbench already covers every unmapped word
  for (int offset = 0; offset < (1 << W_PADDR); offset += 4) begin
    if (tb_map_find(offset) >= 0) continue;
    if (tb_map_find(offset - 4) < 0 && tb_map_find(offset + 4) < 0 && offset % 64 != 32)
      continue;
    apb_timed(-1, 1'b0, offset, 0, 4'h0, rdata, err);
    expect_that(err && rdata == 0, $sformatf("unmapped read at %h served with %h", offset, rdata));
    apb_timed(-1, 1'b1, offset, -1, 4'hf, rdata, err);
    expect_that(err, $sformatf("unmapped write at %h accepted", offset));
  end

  // Sticky bits clear on a one
  write_expect(map_offset_of("IRQ_STATUS"), map_value("IRQ_ALL"), 1'b0, "IRQ_STATUS clear");
  read_expect(map_offset_of("IRQ_STATUS"), 0, "IRQ_STATUS after the clear");
  $display("[%0d] register sweep done, %0d failed checks", cycle, check_failures);
endtask

// Every shadow register against its staging copy
task automatic shadows_staged(input string when);
  int shadow_value, staged_value;
  for (int i = 0; i < tb_map_entries(); i++) begin
    if (!tb_map_shadow(i)) continue;
    read_value(tb_map_offset(i), shadow_value);
    read_value(tb_map_offset(i) + map_value("STG_OFFSET"), staged_value);
    expect_that(shadow_value == staged_value,
                $sformatf("%s: %s shadow %h, staged %h", when, tb_map_name(i), shadow_value,
                          staged_value));
  end
endtask

// Superframe position of the timer in the sampling cycle of a transfer set up in cycle key
task automatic timer_position(output longint key, output longint position);
  int timer, sf;
  bit err;
  longint key_timer, bidx;
  apb_timed(-1, 1'b0, map_offset_of("TIMER"), 0, 4'h0, timer, err);
  key_timer = last_key;
  apb_timed(-1, 1'b0, map_offset_of("SF_COUNT"), 0, 4'h0, sf, err);
  bidx = timer & map_value("TIMER_BIDX_MASK");
  position = longint'(unsigned'(sf)) * BLOCKS_PER_SF + bidx;
  if (bidx + (last_key - key_timer) >= BLOCKS_PER_SF) position -= BLOCKS_PER_SF;
  key = key_timer;
endtask

// Wait for a commit to pass the demapper output, then clear its bit
task automatic wait_commit_done(input string what);
  int status;
  longint start = cycle;
  do begin
    repeat (16) @(posedge clk);
    read_value(map_offset_of("IRQ_STATUS"), status);
    if (cycle - start > 8 * BLOCKS_PER_SF + 2000) begin
      expect_that(1'b0, {what, ": commit never completed"});
      return;
    end
  end while ((status & map_value("IRQ_COMMIT_DONE")) == 0);
  write_expect(map_offset_of("IRQ_STATUS"), map_value("IRQ_COMMIT_DONE"), 1'b0, "clear COMMIT_DONE");
endtask

// Requests that meet on the commit state
task automatic commit_cases();
  int scale_offset = map_offset_of("CFG_DMP_SCALE");
  int staged_offset = scale_offset + map_value("STG_OFFSET");
  int busy = map_value("STATUS_PENDING") | map_value("STATUS_STAGED") | map_value("STATUS_TRAVEL");
  int status, value, first_scale, second_scale, rdata;
  bit err;
  longint key, position, target, decision;

  $display("[%0d] commit cases", cycle);
  write_expect(map_offset_of("IRQ_STATUS"), map_value("IRQ_ALL"), 1'b0, "IRQ_STATUS clear");

  // Arm, then meet the pending commit with a shadow write, a bank write and a second arm
  first_scale = 17 | (16 << 8) | (16 << 16) | (16 << 24);
  second_scale = 18 | (16 << 8) | (16 << 16) | (16 << 24);
  write_expect(scale_offset, first_scale, 1'b0, "shadow write before the arm");
  timer_position(key, position);
  target = position / BLOCKS_PER_SF + 2;
  write_expect(map_offset_of("COMMIT_SF"), int'(target), 1'b0, "arm two superframes ahead");
  read_value(map_offset_of("COMMIT_STATUS"), status);
  expect_that((status & map_value("STATUS_PENDING")) != 0, "arm not pending");
  read_expect(map_offset_of("COMMIT_SF"), int'(target), "COMMIT_SF after the arm");
  write_expect(scale_offset, second_scale, 1'b1, "shadow write while pending");
  read_expect(scale_offset, first_scale, "shadow after the refused write");
  read_value(map_offset_of("CD_ADDR"), value);
  write_expect(map_offset_of("CD_DATA"), 0, 1'b1, "bank write while pending");
  read_expect(map_offset_of("CD_ADDR"), value, "CD_ADDR after the refused bank write");
  write_expect(map_offset_of("COMMIT_SF"), int'(target + 1), 1'b1, "second arm while pending");
  read_value(map_offset_of("COMMIT_STATUS"), status);
  expect_that(refuse_code(status) == map_value("REFUSE_BUSY"),
              $sformatf("second arm refused with code %0d", refuse_code(status)));
  read_value(map_offset_of("IRQ_STATUS"), status);
  expect_that((status & map_value("IRQ_COMMIT_REFUSED")) != 0, "COMMIT_REFUSED not set");
  read_expect(map_offset_of("COMMIT_SF"), int'(target), "COMMIT_SF after the refused arm");

  // Once staged, a shadow write is kept for the next commit and a new arm is refused
  do read_value(map_offset_of("COMMIT_STATUS"), status);
  while ((status & map_value("STATUS_PENDING")) != 0);
  expect_that((status & busy) != 0, "commit neither staged nor travelling after the decision point");
  read_expect(staged_offset, first_scale, "staged scale at the decision point");
  write_expect(scale_offset, second_scale, 1'b0, "shadow write while staged");
  read_expect(staged_offset, first_scale, "staged scale after a shadow write for the next commit");
  timer_position(key, position);
  write_expect(map_offset_of("COMMIT_SF"), int'(position / BLOCKS_PER_SF + 3), 1'b1,
               "arm while staged or travelling");
  read_value(map_offset_of("COMMIT_STATUS"), status);
  expect_that(refuse_code(status) == map_value("REFUSE_BUSY"),
              $sformatf("arm during travel refused with code %0d", refuse_code(status)));
  wait_commit_done("first commit");
  read_expect(staged_offset, first_scale, "staged scale after the first commit");
  read_expect(scale_offset, second_scale, "shadow kept for the next commit");

  // Range and lateness refusals
  timer_position(key, position);
  write_expect(map_offset_of("COMMIT_SF"), int'(position / BLOCKS_PER_SF), 1'b1,
               "arm for the current superframe");
  read_value(map_offset_of("COMMIT_STATUS"), status);
  expect_that(refuse_code(status) == map_value("REFUSE_RANGE"),
              $sformatf("current superframe refused with code %0d", refuse_code(status)));
  timer_position(key, position);
  target = position / BLOCKS_PER_SF + 2;
  decision = (target - 1) * BLOCKS_PER_SF + DP_BIDX;
  apb_timed(key + (decision - position), 1'b1, map_offset_of("COMMIT_SF"), int'(target), 4'hf,
            rdata, err);
  expect_that(err, "arm in the decision-point cycle accepted");
  read_value(map_offset_of("COMMIT_STATUS"), status);
  expect_that(refuse_code(status) == map_value("REFUSE_LATE"),
              $sformatf("arm at the decision point refused with code %0d", refuse_code(status)));

  // Arm one cycle before the decision point, which stages in the next cycle
  timer_position(key, position);
  target = position / BLOCKS_PER_SF + 2;
  decision = (target - 1) * BLOCKS_PER_SF + DP_BIDX;
  apb_timed(key + (decision - position) - 1, 1'b1, map_offset_of("COMMIT_SF"), int'(target),
            4'hf, rdata, err);
  expect_that(!err, "arm one cycle before the decision point refused");
  read_value(map_offset_of("COMMIT_STATUS"), status);
  expect_that((status & map_value("STATUS_PENDING")) == 0 && (status & busy) != 0,
              $sformatf("late arm not staged at once, status %h", status));
  wait_commit_done("late arm");
  read_expect(staged_offset, second_scale, "staged scale after the late arm");

  // Cancel one cycle before, in and one cycle after the decision point
  for (int delta = -1; delta <= 1; delta++) begin
    int scale = (20 + delta) | (16 << 8) | (16 << 16) | (16 << 24);
    int staged_before;
    read_value(staged_offset, staged_before);
    write_expect(scale_offset, scale, 1'b0, "shadow write before the arm");
    timer_position(key, position);
    target = position / BLOCKS_PER_SF + 2;
    decision = (target - 1) * BLOCKS_PER_SF + DP_BIDX;
    write_expect(map_offset_of("COMMIT_SF"), int'(target), 1'b0, "arm before a cancel");
    apb_timed(key + (decision - position) + delta, 1'b1, map_offset_of("CMD"),
              map_value("CMD_CANCEL"), 4'hf, rdata, err);
    read_value(map_offset_of("COMMIT_STATUS"), status);
    $display("[%0d] cancel at decision point %0d: PSLVERR %0d, status %h", cycle, delta, err,
             status);
    if (delta < 0) begin
      expect_that(!err, "cancel before the decision point refused");
      expect_that((status & busy) == 0, "cancelled commit still in flight");
      read_value(map_offset_of("IRQ_STATUS"), value);
      expect_that((value & map_value("IRQ_COMMIT_CANCELLED")) == 0,
                  "CANCEL set COMMIT_CANCELLED");
      read_expect(staged_offset, staged_before, "staging set after a cancel");
    end else begin
      expect_that(err, $sformatf("cancel at decision point %0d accepted", delta));
      expect_that((status & busy) != 0, "commit not staged after a late cancel");
      wait_commit_done("commit after a late cancel");
      read_expect(staged_offset, scale, "staging set after a late cancel");
    end
  end
endtask

// Equalizer snapshot read twice while the taps adapt
task automatic tap_readback();
  int first[EQ_TAP_COUNT], value, differ;
  $display("[%0d] tap snapshot readback", cycle);
  write_expect(map_offset_of("CMD"), map_value("CMD_EQ_SNAP"), 1'b0, "EQ_SNAP");
  for (int pass = 0; pass < 2; pass++) begin
    for (int tap = 0; tap < EQ_TAP_COUNT; tap++) begin
      write_expect(map_offset_of("EQ_TAP_ADDR"), tap, 1'b0, "EQ_TAP_ADDR");
      read_value(map_offset_of("EQ_TAP_DATA"), value);
      if (pass == 0) first[tap] = value;
      else expect_that(value == first[tap], $sformatf("tap %0d changed from %h to %h without EQ_SNAP",
                                                      tap, first[tap], value));
    end
  end

  // A new snapshot may differ, and the model decides its value
  write_expect(map_offset_of("CMD"), map_value("CMD_EQ_SNAP"), 1'b0, "EQ_SNAP");
  differ = 0;
  for (int tap = 0; tap < EQ_TAP_COUNT; tap++) begin
    write_expect(map_offset_of("EQ_TAP_ADDR"), tap, 1'b0, "EQ_TAP_ADDR");
    read_value(map_offset_of("EQ_TAP_DATA"), value);
    if (value != first[tap]) differ++;
  end
  $display("[%0d] %0d of %0d taps moved between snapshots", cycle, differ, EQ_TAP_COUNT);
endtask

// Interrupt set, mask and clear against the irq pin
task automatic irq_cases();
  int refused = map_value("IRQ_COMMIT_REFUSED");
  int status;
  longint key, position;
  $display("[%0d] interrupt set, mask and clear", cycle);
  write_expect(map_offset_of("IRQ_ENABLE"), 0, 1'b0, "IRQ_ENABLE");
  write_expect(map_offset_of("IRQ_STATUS"), map_value("IRQ_ALL"), 1'b0, "IRQ_STATUS clear");
  repeat (2) @(posedge clk);
  expect_that(!irq, "irq high with nothing enabled");
  write_expect(map_offset_of("IRQ_ENABLE"), refused, 1'b0, "IRQ_ENABLE");
  timer_position(key, position);
  irq_trace = 1'b1;
  write_expect(map_offset_of("COMMIT_SF"), int'(position / BLOCKS_PER_SF), 1'b1, "refused arm");
  $display("[%0d] refused arm set up in cycle %0d", cycle, last_key);
  repeat (4) @(posedge clk);
  irq_trace = 1'b0;
  read_value(map_offset_of("IRQ_STATUS"), status);
  expect_that((status & refused) != 0, "refused arm did not set COMMIT_REFUSED");
  expect_that(irq, "irq low with COMMIT_REFUSED set and enabled");
  write_expect(map_offset_of("IRQ_ENABLE"), map_value("IRQ_ALL") & ~refused, 1'b0, "IRQ_ENABLE");
  repeat (2) @(posedge clk);
  read_value(map_offset_of("IRQ_STATUS"), status);
  expect_that(irq == ((status & ~refused & map_value("IRQ_ALL")) != 0),
              "irq does not follow the masked status");
  write_expect(map_offset_of("IRQ_ENABLE"), refused, 1'b0, "IRQ_ENABLE");
  repeat (2) @(posedge clk);
  expect_that(irq, "irq low after enabling a set bit");
  write_expect(map_offset_of("IRQ_STATUS"), refused, 1'b0, "clear COMMIT_REFUSED");
  repeat (2) @(posedge clk);
  expect_that(!irq, "irq high after the clear");
  read_value(map_offset_of("IRQ_STATUS"), status);
  expect_that((status & refused) == 0, "COMMIT_REFUSED still set after the clear");
  write_expect(map_offset_of("IRQ_ENABLE"), 0, 1'b0, "IRQ_ENABLE");
endtask

// Read every shadow register
task automatic read_shadows(output int values[$]);
  int value;
  values.delete();
  for (int i = 0; i < tb_map_entries(); i++) begin
    if (!tb_map_shadow(i)) continue;
    read_value(tb_map_offset(i), value);
    values.push_back(value);
  end
endtask

// Bus reset alone with a commit pending, access in the first cycle after release
task automatic bus_reset_case();
  int old_settings[$], new_settings[$], status, rdata, scale;
  bit err;
  longint key, position;
  $display("[%0d] bus reset with a commit pending", cycle);
  scale = 22 | (16 << 8) | (16 << 16) | (16 << 24);
  write_expect(map_offset_of("CFG_DMP_SCALE"), scale, 1'b0, "shadow write before the arm");
  read_shadows(old_settings);
  timer_position(key, position);
  write_expect(map_offset_of("COMMIT_SF"), int'(position / BLOCKS_PER_SF + 3), 1'b0, "arm");

  @(negedge clk);
  apb_rst_n = 1'b0;
  repeat (5) @(negedge clk);
  release_at_setup = 2;
  apb_timed(-1, 1'b0, map_offset_of("COMMIT_STATUS"), 0, 4'h0, status, err);
  $display("[%0d] first access after the bus reset: status %h, PSLVERR %0d", cycle, status, err);
  expect_that(!err, "access after the bus reset ended with PSLVERR");
  expect_that((status & map_value("STATUS_PENDING")) != 0, "pending commit lost in the bus reset");
  apb_timed(-1, 1'b1, map_offset_of("IRQ_ENABLE"), 0, 4'hf, rdata, err);
  expect_that(!err, "write after the bus reset refused");
  read_shadows(new_settings);
  foreach (old_settings[k])
    expect_that(old_settings[k] == new_settings[k],
                $sformatf("shadow %0d changed from %h to %h by the bus reset", k, old_settings[k],
                          new_settings[k]));
  wait_commit_done("commit across the bus reset");
  read_expect(map_offset_of("CFG_DMP_SCALE") + map_value("STG_OFFSET"), scale,
              "staged scale after the bus reset");
endtask

// Core reset alone, accesses during it and in the first cycle after release
task automatic core_reset_case();
  int rdata;
  bit err;
  $display("[%0d] core reset with accesses", cycle);
  @(negedge clk);
  rst_n = 1'b0;
  repeat (5) @(negedge clk);
  apb_timed(-1, 1'b0, map_offset_of("ID"), 0, 4'h0, rdata, err);
  expect_that(err && rdata == 0, $sformatf("read during the core reset gave %h, PSLVERR %0d", rdata, err));
  apb_timed(-1, 1'b1, map_offset_of("CFG_DMP_SCALE"), 5, 4'hf, rdata, err);
  expect_that(err, "write during the core reset accepted");
  release_at_setup = 1;
  apb_timed(-1, 1'b1, map_offset_of("CFG_DMP_SCALE"), 6, 4'hf, rdata, err);
  $display("[%0d] first access after the core reset: PSLVERR %0d", cycle, err);
  expect_that(err, "write in the first cycle after the core reset accepted");
  repeat (8) @(posedge clk);
  for (int i = 0; i < tb_map_entries(); i++) begin
    if (tb_map_kind(i) != MAP_RW && !(tb_map_kind(i) == MAP_RO && tb_map_reset(i) != MAP_LIVE))
      continue;
    read_expect(tb_map_offset(i), tb_map_reset(i), {tb_map_name(i), " after the core reset"});
  end
  read_value(map_offset_of("COMMIT_STATUS"), rdata);
  expect_that((rdata & map_value("STATUS_FIRST_LOCK")) == 0, "FIRST_LOCK survived the core reset");
  expect_that(!m_axis_tvalid, "LLR output valid after the core reset");
endtask

// Overall verdict of a register or monitor flow
function automatic string flow_reason();
  int probe_total = 0;
  for (int f = 0; f < FIELDS; f++) probe_total += probe_count[f];
  $display("[%0d] %0d failed checks, %0d output mismatches, %0d APB mismatches, %0d unit boundary mismatches, %0d refused transfers",
           cycle, check_failures, mismatches, apb_mismatches, probe_total, apb_errors);
  if (probe_lag_errors != 0)
    return $sformatf("model probes out of step with the frame ports in %0d cycles",
                     probe_lag_errors);
  if (check_failures != 0) return $sformatf("%0d failed checks", check_failures);
  if (mismatches != 0) return $sformatf("%0d output mismatches against the model", mismatches);
  if (apb_mismatches != 0) return $sformatf("%0d APB mismatches against the model", apb_mismatches);
  if (probe_total != 0) return $sformatf("%0d unit boundary mismatches against the model", probe_total);
  if (apb_errors != 0) return $sformatf("%0d APB transfers refused", apb_errors);
  if (held_violations != 0 || gap_errors != 0) return "stream rule broken";
  return "";
endfunction

// Register map, commits, taps, interrupts and both resets
task automatic run_regs();
  string reason;
  reset_port_check = 1'b1;
  channel_on = 1'b1;
  reset_all();
  map_sweep();
  program_receiver(0);
  repeat (8) @(posedge clk);
  shadows_staged("after APPLY_NOW");
  wait_lock(400000);
  check_traffic(1, reason);
  expect_that(reason == "", {"traffic before the register cases: ", reason});
  commit_cases();
  tap_readback();
  irq_cases();
  bus_reset_case();
  core_reset_case();
  reason = flow_reason();
  finish(reason == "", reason);
endtask

// Read a counter and check it against an expected count
task automatic counter_expect(input string name, input longint expected);
  int value;
  read_value(map_offset_of(name), value);
  $display("[%0d] %s reads %0d, %0d expected", cycle, name, value, expected);
  expect_that(longint'(unsigned'(value)) == expected, $sformatf("%s reads %0d, %0d expected",
                                                                 name, value, expected));
endtask

// Counter against the model's frame events between the clear and this read. The clear reaches
// the counters in the cycle after its access cycle and a read samples in its access cycle, so
// port events from three cycles after the clear setup to the read setup are counted. Totals
// lag the ports by a cycle.
task automatic counter_window(input string name, ref longint sums[$], input longint clear_key);
  int value;
  longint expected;
  read_value(map_offset_of(name), value);
  expected = events_between(sums, clear_key + 4, last_key + 1);
  $display("[%0d] %s reads %0d, the model's frame unit gives %0d (ports from cycle %0d to %0d)",
           cycle, name, value, expected, clear_key + 3, last_key);
  expect_that(expected >= 0 && longint'(unsigned'(value)) == expected,
              $sformatf("%s reads %0d, %0d expected", name, value, expected));
endtask

// Poll SEQ_STATUS until the step is reached, or left when leave is set
task automatic wait_step(input int step, input bit leave, input longint limit, input string what);
  int status;
  longint start = cycle;
  forever begin
    read_value(map_offset_of("SEQ_STATUS"), status);
    if (((status & map_value("STEP_MASK")) == step) != leave) return;
    if (cycle - start > limit) begin
      expect_that(1'b0, $sformatf("%s: step %0d not %s within %0d cycles", what, step,
                                  leave ? "left" : "reached", limit));
      return;
    end
    repeat (8) @(posedge clk);
  end
endtask

function automatic real channel_value(input string name);
  return msl_channel_get_param(channel, name);
endfunction

task automatic channel_change(input string name, input real value);
  if (msl_channel_set_param(channel, name, value) != 0)
    finish(1'b0, {"channel generator has no setting ", name});
endtask

// Channel events while locked, then an alignment step, a loss of frame and a timeout
task automatic counter_cases();
  longint clear_key;
  longint sat_base[4];
  real pilot_base, injected, slips_base;
  int status, burst_blocks;

  $display("[%0d] counter cases", cycle);
  write_expect(map_offset_of("IRQ_STATUS"), map_value("IRQ_ALL"), 1'b0, "IRQ_STATUS clear");
  write_expect(map_offset_of("CMD"), map_value("CMD_CNT_CLEAR"), 1'b0, "CNT_CLEAR");
  clear_key = last_key;
  events_from(clear_key);
  sat_base = sat_driven;
  repeat (64) @(posedge clk);

  // Invert every 8th pilot of both polarizations for two superframes
  pilot_base = channel_value("pilot_errors_x") + channel_value("pilot_errors_y");
  channel_change("pilot_error_pols", 3.0);
  channel_change("pilot_error_every", real'(PILOT_ERROR_EVERY));
  repeat (2 * BLOCKS_PER_SF) @(posedge clk);
  channel_change("pilot_error_every", 0.0);
  injected = channel_value("pilot_errors_x") + channel_value("pilot_errors_y") - pilot_base;
  $display("[%0d] channel inverted %0d pilots", cycle, longint'(injected));
  expect_that(injected > 0, "channel inverted no pilot");
  repeat (FLUSH_CYCLES) @(posedge clk);
  counter_expect("MON_PILOT_ERR", longint'(injected));
  counter_window("MON_PILOT_ERR", pilot_err_sum, clear_key);
  counter_window("MON_PILOT_CNT", pilot_cnt_sum, clear_key);

  // Hold TREADY low for three cycles
  $display("[%0d] TREADY low for 3 cycles", cycle);
  stall_left = 3;
  repeat (64) @(posedge clk);

  // Raise the ADC gain threefold for two blocks
  burst_blocks = 2;
  $display("[%0d] saturation burst of %0d blocks", cycle, burst_blocks);
  channel_change("burst_gain", 3.0);
  channel_change("burst_blocks", real'(burst_blocks));
  channel_change("burst_block", channel_value("adc_block") + 4.0);
  repeat (64) @(posedge clk);
  for (int lane = 0; lane < 4; lane++)
    expect_that(sat_driven[lane] - sat_base[lane] == burst_blocks,
                $sformatf("lane %0d saturated in %0d blocks, the burst has %0d", lane,
                          sat_driven[lane] - sat_base[lane], burst_blocks));

  // Step the carrier of both polarizations by a quarter turn
  $display("[%0d] quarter-turn slip of both polarizations", cycle);
  slips_base = channel_value("slips_sent");
  channel_change("slip_pols", 3.0);
  channel_change("slip_at", channel_value("tx_symbol") + real'(4 * P + 7));
  channel_change("slip_turn", 1.0);
  repeat (2 * BLOCKS_PER_SF + FLUSH_CYCLES) @(posedge clk);
  expect_that(channel_value("slips_sent") - slips_base == 1.0, "channel sent no slip");
  counter_expect("MON_SLIP", 2);
  counter_window("MON_SLIP", slip_sum, clear_key);
  read_value(map_offset_of("SEQ_STATUS"), status);
  expect_that((status & map_value("STEP_MASK")) == LOCKED_STEP, "lock lost at the slip");

  // Delay every lane by one symbol, which the alignment monitor takes back in one step
  $display("[%0d] delay of one symbol", cycle);
  shift_symbol = 1'b1;
  wait_step(LOCKED_STEP, 1'b1, 2 * BLOCKS_PER_SF + 2000, "alignment step");
  wait_lock(400000);
  tb_ber_restart(ber);

  // Lose the frame, and let the first alignment after it time out
  $display("[%0d] frame off", cycle);
  channel_change("frame_on", 0.0);
  wait_step(LOCKED_STEP, 1'b1, 8 * BLOCKS_PER_SF + 2000, "loss of frame");
  write_expect(map_offset_of("SEQ_STEP1") + 4 * (map_value("STEP_ALIGN") - 1), 2 << 16, 1'b0,
               "short ALIGN timeout");
  channel_change("frame_on", 1.0);
  $display("[%0d] frame on, ALIGN times out after 2 cycles", cycle);
  begin
    int timeouts;
    longint start = cycle;
    do begin
      read_value(map_offset_of("MON_TIMEOUT"), timeouts);
      if (cycle - start > 8 * BLOCKS_PER_SF + 2000) begin
        expect_that(1'b0, "ALIGN never timed out");
        break;
      end
    end while (timeouts == 0);
  end
  write_expect(map_offset_of("SEQ_STEP1") + 4 * (map_value("STEP_ALIGN") - 1),
               ALIGN_TIMEOUT << 16, 1'b0, "ALIGN timeout");
  wait_lock(400000);
  tb_ber_restart(ber);
  repeat (FLUSH_CYCLES) @(posedge clk);

  // Every counter against the run
  counter_expect("MON_DROP", 3);
  for (int lane = 0; lane < 4; lane++)
    counter_expect($sformatf("MON_SAT%0d", lane), sat_driven[lane] - sat_base[lane]);
  counter_expect("MON_LOCK_LOSS", 1);
  counter_expect("MON_TIMEOUT", 1);
  counter_expect("MON_ALIGN", 1);

  // The relock after the alignment step is the first entry into LOCKED since the clear
  counter_expect("MON_RELOCK", 1);
  counter_window("MON_SLIP", slip_sum, clear_key);
  counter_window("MON_PILOT_ERR", pilot_err_sum, clear_key);
  counter_window("MON_PILOT_CNT", pilot_cnt_sum, clear_key);
  read_value(map_offset_of("IRQ_STATUS"), status);
  expect_that((status & map_value("IRQ_LOCK_LOST")) != 0 && (status & map_value("IRQ_TIMEOUT")) != 0 &&
              (status & map_value("IRQ_SLIP")) != 0 && (status & map_value("IRQ_ALIGN_STEP")) != 0 &&
              (status & map_value("IRQ_DROP")) != 0 && (status & map_value("IRQ_ADC_SAT")) != 0 &&
              (status & map_value("IRQ_LOCKED")) != 0,
              $sformatf("IRQ_STATUS %h misses an event of the run", status));
endtask

// First valid block of the model whose EVM sums make up the readout, -1 when none does. The
// interval restarted by a write set up in cycle key starts with the CPR outputs of cycle
// key + 3, so that block is the one expected.
function automatic int evm_window_start(input longint sums[4]);
  longint total[4];
  int blocks = evm_cycles.size();
  bit same;
  for (int k = 0; k < 4; k++) total[k] = 0;
  for (int last = 0; last < blocks; last++) begin
    for (int k = 0; k < 4; k++) begin
      total[k] += evm_history[4*last+k];
      if (last >= EVM_INTERVAL) total[k] -= evm_history[4*(last-EVM_INTERVAL)+k];
    end
    same = last >= EVM_INTERVAL - 1;
    for (int k = 0; k < 4; k++) if (total[k] != sums[k]) same = 1'b0;
    if (same) return last - EVM_INTERVAL + 1;
  end
  return -1;
endfunction

function automatic int evm_expected_start(input longint key);
  foreach (evm_cycles[i]) if (evm_cycles[i] >= key + 3) return i;
  return -1;
endfunction

// One consistent set of EVM and pilot sums, as software reads them
task automatic read_evm(output longint sums[4], output int words[8], output longint model_sums[4],
                        output int pilot_words[PEVM_WORDS]);
  int count_before, count_after, model_words[8];
  do begin
    read_value(map_offset_of("MON_EVM_COUNT"), count_before);
    for (int k = 0; k < 8; k++) begin
      read_value(map_offset_of("MON_EVM_ERR_X_LO") + 4 * k, words[k]);
      model_words[k] = model_rdata;
    end
    for (int k = 0; k < PEVM_WORDS; k++)
      read_value(map_offset_of("MON_PEVM_NUM") + 4 * k, pilot_words[k]);
    read_value(map_offset_of("MON_EVM_COUNT"), count_after);
  end while (count_before != count_after);
  for (int k = 0; k < 4; k++) begin
    sums[k] = longint'(unsigned'(words[2*k])) |
        (longint'(words[2*k+1] & map_value("EVM_HI_MASK")) << 32);
    model_sums[k] = longint'(unsigned'(model_words[2*k])) |
        (longint'(model_words[2*k+1] & map_value("EVM_HI_MASK")) << 32);
  end
endtask

// EVM SNR of one interval at one channel Es/N0
task automatic snr_point(input int format, input real esn0_db);
  longint sums[4], model_sums[4], clear_key, restart_key, start;
  int words[8], pilot_words[PEVM_WORDS], count, first, expected_first, model_first;
  real snr_x, snr_y, ideal, below, theory, pilot_x, pilot_y;

  channel_change("esn0_db", esn0_db);
  repeat (SETTLE_CYCLES) @(posedge clk);

  // Restart the interval and the pilot counters together
  write_expect(map_offset_of("CMD"), map_value("CMD_CNT_CLEAR"), 1'b0, "CNT_CLEAR");
  clear_key = last_key;
  events_from(clear_key);
  evm_history.delete();
  evm_cycles.delete();
  write_expect(map_offset_of("MON_INTERVAL"), EVM_INTERVAL, 1'b0, "MON_INTERVAL");
  restart_key = last_key;
  start = cycle;
  do begin
    repeat (32) @(posedge clk);
    read_value(map_offset_of("MON_EVM_COUNT"), count);
    if (cycle - start > 2 * EVM_INTERVAL + 2000) begin
      expect_that(1'b0, "no EVM interval completed");
      return;
    end
  end while (count == 0);
  read_evm(sums, words, model_sums, pilot_words);
  first = evm_window_start(sums);
  expected_first = evm_expected_start(restart_key);
  model_first = evm_window_start(model_sums);
  $display("[%0d] EVM interval restarted in cycle %0d starts with the CPR outputs of cycle %0d, %0d in the model, %0d expected",
           cycle, restart_key + 3, first >= 0 ? evm_cycles[first] : -1,
           model_first >= 0 ? evm_cycles[model_first] : -1,
           expected_first >= 0 ? evm_cycles[expected_first] : -1);
  expect_that(first >= 0, "EVM sums are not the sum of one interval of the model's CPR outputs");
  expect_that(first == expected_first, "EVM interval does not start where the restart puts it");

  // Decision-directed SNR, which reads high where decisions err, beside the ideal receiver's
  snr_x = tb_evm_snr_db(words[4], words[5], words[0], words[1]);
  snr_y = tb_evm_snr_db(words[6], words[7], words[2], words[3]);
  ideal = tb_evm_ideal_snr_db(format, P, G, esn0_db);
  $display("[%0d] format %0d, Es/N0 %.1f dB: EVM SNR X %.2f dB, Y %.2f dB, ideal receiver %.2f dB",
           cycle, format, esn0_db, snr_x, snr_y, ideal);

  // Each aligned block without a pilot bit error adds its P/32 pilots
  expect_that(pilot_words[0] > 0 && pilot_words[0] <= EVM_INTERVAL * (P / 32),
              $sformatf("MON_PEVM_NUM reads %0d after an interval of %0d blocks, at most %0d expected",
                        pilot_words[0], EVM_INTERVAL, EVM_INTERVAL * (P / 32)));

  // Pilot-aided Es/N0 against the channel's
  pilot_x = tb_pevm_esn0_db(format, pilot_words[0], pilot_words[1], pilot_words[3],
                            pilot_words[4], pilot_words[6], 0);
  pilot_y = tb_pevm_esn0_db(format, pilot_words[0], pilot_words[2], pilot_words[3],
                            pilot_words[5], pilot_words[6], 16);
  $display("[%0d] format %0d, Es/N0 %.1f dB: pilot-aided Es/N0 X %.2f dB (%.2f off), Y %.2f dB (%.2f off) over %0d pilots",
           cycle, format, esn0_db, pilot_x, pilot_x - esn0_db, pilot_y, pilot_y - esn0_db,
           pilot_words[0]);
  below = (format < 2 ? 1.0 : 1.5) + SNR_SPREAD_DB;
  theory = tb_ber_theory(format, esn0_db);
  if (theory >= 1e-4 && theory <= 1e-2)
    expect_that(pilot_x > esn0_db - below && pilot_x < esn0_db + SNR_ABOVE_DB &&
                pilot_y > esn0_db - below && pilot_y < esn0_db + SNR_ABOVE_DB,
                $sformatf("format %0d at %.1f dB: pilot-aided Es/N0 %.2f and %.2f dB outside -%.1f/+%.1f dB",
                          format, esn0_db, pilot_x, pilot_y, below, SNR_ABOVE_DB));
  else
    $display("[%0d] format %0d at %.1f dB: theory BER %.1e, outside 1e-4 to 1e-2, SNR not judged",
             cycle, format, esn0_db, theory);
  counter_window("MON_PILOT_ERR", pilot_err_sum, clear_key);
  counter_window("MON_PILOT_CNT", pilot_cnt_sum, clear_key);
  write_expect(map_offset_of("MON_INTERVAL"), 0, 1'b0, "MON_INTERVAL");
endtask

// Change the format by a commit, with the channel switching at the named superframe
task automatic format_commit(input int format);
  longint key, position, target;
  real sent;
  int status;
  $display("[%0d] commit of format %0d", cycle, format);
  write_expect(map_offset_of("CFG_MODE"), format | (2 << map_value("CPR_A_SHIFT")), 1'b0,
               "CFG_MODE");

  // Arm early in a superframe, while the channel still sends the same one
  do timer_position(key, position); while (position % BLOCKS_PER_SF >= BLOCKS_PER_SF / 4);
  target = position / BLOCKS_PER_SF + 2;
  write_expect(map_offset_of("COMMIT_SF"), int'(target), 1'b0, "format arm");

  // Switch the channel at the start of the superframe after the next one it sends
  sent = $floor((real'(sf_offset) + channel_value("tx_symbol")) / real'(SF_LEN));
  while ($floor((real'(sf_offset) + channel_value("tx_symbol")) / real'(SF_LEN)) == sent)
    @(posedge clk);
  channel_change("next_format", real'(format));
  wait_commit_done("format commit");
  read_value(map_offset_of("SEQ_STATUS"), status);
  expect_that((status & map_value("STEP_MASK")) == LOCKED_STEP,
              $sformatf("lock lost at the change to format %0d", format));
endtask

// Three channel SNRs per format, the format changed by commits
task automatic snr_cases();
  real points[4][3] = '{'{8.0, 11.0, 14.0}, '{14.0, 17.0, 20.0}, '{17.0, 20.0, 23.0},
                        '{20.0, 23.0, 26.0}};
  channel_change("awgn_on", 1.0);
  for (int format = 0; format < 4; format++) begin
    if (!FMT_SUPPORT[format]) continue;
    $display("[%0d] EVM SNR for format %0d", cycle, format);
    channel_change("esn0_db", points[format][2]);
    if (format != 0) format_commit(format);
    for (int k = 2; k >= 0; k--) snr_point(format, points[format][k]);
  end
endtask

// Event counters, pilot errors and EVM SNR
task automatic run_monitor();
  string reason;
  reset_port_check = 1'b1;
  channel_on = 1'b1;
  reset_all();
  program_receiver(0);
  wait_lock(400000);
  check_traffic(1, reason);
  expect_that(reason == "", {"traffic before the counter cases: ", reason});
  counter_cases();
  snr_cases();
  reason = flow_reason();
  finish(reason == "", reason);
endtask
