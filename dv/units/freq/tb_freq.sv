// Frequency unit testbench

module tb_freq;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  import "DPI-C" function chandle msl_freq_model_new(input int p);
  import "DPI-C" function void msl_freq_model_step(
    input chandle h,
    input int rst_n,
    input int eq_x[],
    input int eq_y[],
    input int eq_tag,
    input int ing_sat_eq,
    input bit [743:0] reg_stg_cfg,
    input int seq_frq_mode,
    output int frq_x[],
    output int frq_y[],
    output int frq_tag,
    output int frq_ph[],
    output int frq_est
  );

  localparam real TWO_PI = 6.283185307179586;
  localparam integer WATCHDOG = 200000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [W_SYM_BUS-1:0] eq_x = '0;
  reg [W_SYM_BUS-1:0] eq_y = '0;
  reg [W_TAG-1:0] eq_tag = '0;
  reg ing_sat_eq = 1'b0;
  reg [W_CFG-1:0] reg_stg_cfg = '0;
  reg [1:0] seq_frq_mode = FRQ_MODE_HOLD;
  wire [W_SYM_BUS-1:0] frq_x;
  wire [W_SYM_BUS-1:0] frq_y;
  wire [W_TAG-1:0] frq_tag;
  wire [W_PH_BUS-1:0] frq_ph;
  wire [W_STATUS-1:0] frq_est;

  msl_freq dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .eq_x        (eq_x),
      .eq_y        (eq_y),
      .eq_tag      (eq_tag),
      .ing_sat_eq  (ing_sat_eq),
      .reg_stg_cfg (reg_stg_cfg),
      .seq_frq_mode(seq_frq_mode),
      .frq_x       (frq_x),
      .frq_y       (frq_y),
      .frq_tag     (frq_tag),
      .frq_ph      (frq_ph),
      .frq_est     (frq_est)
  );

  always #5 clk = ~clk;

  chandle model;
  int model_x[2*P];
  int model_y[2*P];
  int model_ph[G];
  int in_x[2*P];
  int in_y[2*P];
  int model_tag;
  int model_est;
  int errors = 0;
  int checked_blocks = 0;
  longint cycle = 0;
  longint symbol_index = 0;
  real offset = 0.0;
  real start_phase = 0.3;
  real noise = 0.0;
  real block_step = 0.0;
  longint block_count = 0;
  int seed = 1;
  string test_name = "coarse";
  int format_level = 0;
  int symbol_format = 0;
  real grid = 128.0;
  real level_gain = 1.0;
  string format_name = "qpsk";
  int block_index = 0;
  real last_residual = 0.0;
  int have_last = 0;
  real worst_jump = 0.0;
  real burst_gain = 1.0;
  real burst_offset = 0.0;
  real burst_phase = 0.0;
  int last_est = 0;
  int largest_move = 0;
  real drift_rate = 0.0;
  real drift_per_symbol = 0.0;
  longint drift_start = -1;
  bit qpsk_pilots = 1'b0;
  real pilot_level = 1.0;
  real esn0_db = -1.0;

  // Mean symbol energy of a format in grid units squared
  function automatic int format_energy(input int format);
    case (format)
      FMT_QAM16: return 10;
      FMT_QAM32: return 20;
      FMT_QAM64: return 42;
      default:   return 2;
    endcase
  endfunction

  // Gaussian sample
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  // Clamp to the symbol range
  function automatic int clamp_sym(real value);
    int v;
    v = int'($floor(value + 0.5));
    if (v > 511) v = 511;
    if (v < -512) v = -512;
    return v;
  endfunction

  // Phase of the carrier drift in turns, a quadratic from the symbol where it starts
  function automatic real drift_phase(input longint symbol);
    real elapsed;
    if (drift_start < 0 || symbol < drift_start) return 0.0;
    elapsed = real'(symbol - drift_start);
    return 0.5 * drift_per_symbol * elapsed * elapsed;
  endfunction

  // Carrier offset in turns per symbol at a symbol, drift included
  function automatic real carrier_offset(input longint symbol);
    if (drift_start < 0 || symbol < drift_start) return offset;
    return offset + drift_per_symbol * real'(symbol - drift_start);
  endfunction

  // Build the next input block of grid points, rotated by the offset
  task automatic make_block();
    for (int k = 0; k < P; k++) begin
      for (int pol = 0; pol < 2; pol++) begin
        int  a;
        int  b;
        real point_re;
        real point_im;
        real angle;
        real re;
        real im;
        // Draw a point of the format, leaving out the 32QAM corners
        do begin
          a = 2 * int'($urandom_range(format_level, 0)) + 1;
          b = 2 * int'($urandom_range(format_level, 0)) + 1;
        end while (symbol_format == FMT_QAM32 && a == 5 && b == 5);
        if ($urandom_range(1, 0)) a = -a;
        if ($urandom_range(1, 0)) b = -b;
        point_re = real'(a);
        point_im = real'(b);

        // Put a QPSK pilot at the mean symbol energy on the pilot lanes
        if (qpsk_pilots && k % SUB_LEN == 0) begin
          point_re = a < 0 ? -pilot_level : pilot_level;
          point_im = b < 0 ? -pilot_level : pilot_level;
        end
        angle = TWO_PI * (offset * real'(symbol_index + k) + block_step * real'(block_count) +
                          burst_phase + burst_offset * real'(k) + start_phase + 0.1 * pol +
                          drift_phase(symbol_index + k));
        re = (point_re * $cos(angle) - point_im * $sin(angle)) * grid * level_gain * burst_gain;
        im = (point_re * $sin(angle) + point_im * $cos(angle)) * grid * level_gain * burst_gain;
        re = re + noise * gauss();
        im = im + noise * gauss();
        if (pol == 0) begin
          in_x[2*k]   = clamp_sym(re);
          in_x[2*k+1] = clamp_sym(im);
        end else begin
          in_y[2*k]   = clamp_sym(re);
          in_y[2*k+1] = clamp_sym(im);
        end
      end
    end
    for (int k = 0; k < 2 * P; k++) begin
      eq_x[k*W_SYM+:W_SYM] = in_x[k][W_SYM-1:0];
      eq_y[k*W_SYM+:W_SYM] = in_y[k][W_SYM-1:0];
    end
    symbol_index += P;
    block_count++;
    burst_phase += burst_offset * real'(P);
  endtask

  // Fully random input symbols
  task automatic make_random_block();
    for (int k = 0; k < 2 * P; k++) begin
      in_x[k] = int'($urandom_range(1023, 0)) - 512;
      in_y[k] = int'($urandom_range(1023, 0)) - 512;
      eq_x[k*W_SYM+:W_SYM] = in_x[k][W_SYM-1:0];
      eq_y[k*W_SYM+:W_SYM] = in_y[k][W_SYM-1:0];
    end
    symbol_index += P;
  endtask

  // Signed field of a bus, kept out of line, because every inlined call of tick would copy it
  // into the unrolled lane loops of one function that takes the C++ compiler about 9 GB
  function automatic int field(input logic [W_SYM_BUS-1:0] bus, input int index);
    /*verilator no_inline_task*/
    return int'($signed(bus[index*W_SYM+:W_SYM]));
  endfunction

  // Compare the outputs of this cycle with the model
  task automatic compare();
    if (cycle == 0) return;
    if (frq_tag != model_tag[W_TAG-1:0]) begin
      errors++;
      if (errors < 10) $display("cycle %0d: tag %h, model %h", cycle, frq_tag, model_tag);
    end
    if (frq_est != model_est) begin
      errors++;
      if (errors < 10)
        $display("cycle %0d: frq_est %0d, model %0d", cycle, $signed(frq_est), model_est);
    end
    if (frq_tag[TAG_VALID]) begin
      checked_blocks++;
      for (int k = 0; k < 2 * P; k++) begin
        if (field(frq_x, k) != model_x[k] || field(frq_y, k) != model_y[k]) begin
          errors++;
          if (errors < 10)
            $display(
                "cycle %0d: word %0d x %0d model %0d, y %0d model %0d",
                cycle,
                k,
                field(
                    frq_x, k
                ),
                model_x[k],
                field(
                    frq_y, k
                ),
                model_y[k]
            );
        end
      end
      for (int k = 0; k < G; k++) begin
        if (int'(frq_ph[k*W_PH+:W_PH]) != (model_ph[k] & 16'hffff)) begin
          errors++;
          if (errors < 10)
            $display(
                "cycle %0d: ph %0d = %0d, model %0d", cycle, k, frq_ph[k*W_PH+:W_PH], model_ph[k]
            );
        end
      end
    end
  endtask

  // Residual phase of an output symbol from its fourth power, in turns
  function automatic real residual(input int re, input int im);
    real angle;
    angle = $atan2(real'(im), real'(re));
    return angle / TWO_PI;
  endfunction

  // Phase step between the last lane of one block and lane 0 of the next
  task automatic check_continuity();
    real first;
    real last;
    real jump;
    if (!frq_tag[TAG_VALID]) return;
    first = residual(field(frq_x, 0), field(frq_x, 1));
    last  = residual(field(frq_x, 2 * P - 2), field(frq_x, 2 * P - 1));
    if (have_last) begin
      jump = first - last_residual;
      jump = jump - $floor(jump * 4.0 + 0.5) / 4.0;
      if (jump < 0) jump = -jump;
      if (jump > worst_jump) worst_jump = jump;
    end
    last_residual = last;
    have_last = 1;
  endtask

  // One clock: drive, step the model, compare, advance
  task automatic tick(input bit random_data);
    if (random_data) make_random_block();
    else make_block();
    msl_freq_model_step(model, int'(rst_n), in_x, in_y, int'(eq_tag), int'(ing_sat_eq), reg_stg_cfg,
                        int'(seq_frq_mode), model_x, model_y, model_tag, model_ph, model_est);
    // Let an asynchronous reset settle before sampling
    #1;
    compare();
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog");
  endtask

  task automatic set_gains(input int kc, input int kp, input int ki);
    reg_stg_cfg[CFG_FRQ_KC_LSB+:W_GAIN] = kc[W_GAIN-1:0];
    reg_stg_cfg[CFG_FRQ_KP_LSB+:W_GAIN] = kp[W_GAIN-1:0];
    reg_stg_cfg[CFG_FRQ_KI_LSB+:W_GAIN] = ki[W_GAIN-1:0];
  endtask

  real estimate;
  real expected;
  real tolerance;
  int  blocks;

  // Drift case figures of the specification, in units of F
  localparam int DRIFT_KC = 6;
  localparam int DRIFT_KP = 1;
  localparam int DRIFT_KI = 3;
  localparam int DRIFT_SETTLE_UPDATES = 128;
  localparam int DRIFT_JUDGE_UPDATES = 32;
  localparam real DRIFT_SETTLED_LAG = 16.0;
  localparam real DRIFT_PEAK_UPDATES = 7.0;

  // Wander bounds of the specification, densest format of each build
  localparam real WANDER_BOUND_QAM64 = 256.0;
  localparam real WANDER_BOUND_QAM32 = 430.0;
  localparam int WANDER_SETTLE_UPDATES = 48;
  localparam int WANDER_JUDGE_UPDATES = 384;

  // Rms of the word against the carrier in the hold phase, QPSK pilots among the data
  task automatic run_wander();
    int  update_blocks;
    real bound;
    real error;
    real square_sum;
    real mean_sum;
    int  count;
    real rms;
    update_blocks = 1 << DRIFT_KC;
    bound = symbol_format == FMT_QAM64 ? WANDER_BOUND_QAM64 :
        symbol_format == FMT_QAM32 ? WANDER_BOUND_QAM32 : 0.0;
    if (bound == 0.0) begin
      errors++;
      $display("no wander bound for %s", format_name);
      return;
    end
    set_gains(DRIFT_KC, DRIFT_KP, DRIFT_KI);
    reg_stg_cfg[CFG_FMT_LSB+:2] = 2'(symbol_format);
    eq_tag = '0;
    eq_tag[TAG_VALID] = 1'b1;
    eq_tag[TAG_ALIGNED] = 1'b1;
    eq_tag[TAG_COMMIT] = 1'b1;
    tick(0);
    eq_tag[TAG_COMMIT] = 1'b0;
    seq_frq_mode = FRQ_MODE_TRACK;

    // Pull in from a zero word and settle
    for (int b = 0; b < WANDER_SETTLE_UPDATES * update_blocks; b++) begin
      if (b % (16 * update_blocks) == 0) $display("settle block %0d, frq_est %0d", b, $signed(frq_est));
      tick(0);
    end

    // Measure the word against the carrier
    square_sum = 0.0;
    mean_sum = 0.0;
    count = 0;
    for (int b = 0; b < WANDER_JUDGE_UPDATES * update_blocks; b++) begin
      error = offset * 16777216.0 - real'($signed(frq_est));
      square_sum += error * error;
      mean_sum += error;
      count++;
      if (b % (64 * update_blocks) == 0)
        $display("hold block %0d, frq_est %0d, error %.1f units", b, $signed(frq_est), error);
      tick(0);
    end
    rms = $sqrt(square_sum / real'(count));
    $display("wander %.1f units rms over %0d updates, mean %.1f, %s at Es/N0 %.1f dB, bound %.1f",
             rms, WANDER_JUDGE_UPDATES, mean_sum / real'(count), format_name, esn0_db, bound);
    if (rms > bound) begin
      errors++;
      $display("wander above the bound of the specification");
    end
  endtask

  // Carrier drift from the end of the pull-in, then the settled lag
  task automatic run_drift();
    int  update_blocks;
    int  judge_from;
    real per_update;
    real lag;
    real peak;
    real lag_sum;
    int  lag_count;
    update_blocks = 1 << DRIFT_KC;
    set_gains(DRIFT_KC, DRIFT_KP, DRIFT_KI);
    eq_tag[TAG_ALIGNED] = 1'b1;
    eq_tag[TAG_COMMIT]  = 1'b1;
    tick(0);
    eq_tag[TAG_COMMIT] = 1'b0;
    seq_frq_mode = FRQ_MODE_TRACK;

    // Pull in for twice the 8 updates, then start the drift
    for (int b = 0; b < 16 * update_blocks; b++) tick(0);
    drift_per_symbol = drift_rate / ((real'(P) * 480.0e6) ** 2);
    per_update = drift_per_symbol * real'(update_blocks * P) * 16777216.0;
    drift_start = symbol_index;
    $display("drift of %.3e Hz/s from frq_est %0d, %.2f units of F per update", drift_rate,
             $signed(frq_est), per_update);

    // Follow the lag of the word against the carrier over the drift
    peak = 0.0;
    lag_sum = 0.0;
    lag_count = 0;
    judge_from = DRIFT_SETTLE_UPDATES * update_blocks;
    blocks = (DRIFT_SETTLE_UPDATES + DRIFT_JUDGE_UPDATES) * update_blocks;
    for (int b = 0; b < blocks; b++) begin
      lag = carrier_offset(symbol_index) * 16777216.0 - real'($signed(frq_est));
      if (lag > peak) peak = lag;
      if (-lag > peak) peak = -lag;
      if (b >= judge_from) begin
        lag_sum += lag;
        lag_count++;
      end
      if (b % (16 * update_blocks) == 0)
        $display("drift block %0d, frq_est %0d, lag %.1f units", b, $signed(frq_est), lag);
      tick(0);
    end

    // Judge the settled lag and the peak of the transient
    lag = lag_sum / real'(lag_count);
    $display("mean lag %.2f units over the last %0d updates (limit %.1f), peak %.1f units, %.2f updates of drift (limit %.1f)",
             lag, DRIFT_JUDGE_UPDATES, DRIFT_SETTLED_LAG, peak, peak / per_update,
             DRIFT_PEAK_UPDATES);
    if (lag > DRIFT_SETTLED_LAG || -lag > DRIFT_SETTLED_LAG) begin
      errors++;
      $display("settled lag outside %.1f units", DRIFT_SETTLED_LAG);
    end
    if (peak > DRIFT_PEAK_UPDATES * per_update) begin
      errors++;
      $display("transient lag above %.1f updates of drift", DRIFT_PEAK_UPDATES);
    end
    if (per_update * real'(1 << DRIFT_KI) < 4.0 * DRIFT_SETTLED_LAG) begin
      errors++;
      $display("drift too slow to tell a second-order loop from a first-order one");
    end
  endtask

  // Dropout case figures, in updates of the recommended KC
  localparam int DROPOUT_UPDATES = 20;
  localparam int DROPOUT_SETTLE_UPDATES = 32;
  localparam int DROPOUT_FLUSH_BLOCKS = 2 * (1 << DRIFT_KC) + 40;
  localparam int DROPOUT_RELOCK_UPDATES = 32;
  localparam real RESIDUAL_BOUND = 256.0;

  // Settle in hold, zero every input symbol, then check that the loop stood still and relocks
  task automatic run_dropout();
    int update_blocks;
    int frozen_word;
    int frozen_drift;
    int moves;
    real error;
    update_blocks = 1 << DRIFT_KC;
    set_gains(DRIFT_KC, DRIFT_KP, DRIFT_KI);
    eq_tag[TAG_ALIGNED] = 1'b1;
    eq_tag[TAG_COMMIT]  = 1'b1;
    tick(0);
    eq_tag[TAG_COMMIT] = 1'b0;
    seq_frq_mode = FRQ_MODE_TRACK;

    // Settle well past the pull-in
    for (int b = 0; b < DROPOUT_SETTLE_UPDATES * update_blocks; b++) tick(0);
    $display("dropout of %0d updates from frq_est %0d, drift word %0d", DROPOUT_UPDATES,
             $signed(frq_est), $signed(dut.u_track.drift));

    // Zero the input and let the windows in flight finish
    burst_gain = 0.0;
    for (int b = 0; b < DROPOUT_FLUSH_BLOCKS; b++) tick(0);
    frozen_word = $signed(frq_est);
    frozen_drift = $signed(dut.u_track.drift);

    // Check that no empty window moves the word or the drift word
    moves = 0;
    for (int b = DROPOUT_FLUSH_BLOCKS; b < DROPOUT_UPDATES * update_blocks; b++) begin
      if ($signed(frq_est) != frozen_word || $signed(dut.u_track.drift) != frozen_drift) moves++;
      if (b % (4 * update_blocks) == 0)
        $display("dropout block %0d, frq_est %0d, drift word %0d", b, $signed(frq_est),
                 $signed(dut.u_track.drift));
      tick(0);
    end
    $display("%0d dropout blocks with the word or the drift word moved", moves);
    if (moves != 0) begin
      errors++;
      $display("loop moved on windows without signal");
    end

    // Restore the signal and check the residual
    burst_gain = 1.0;
    for (int b = 0; b < DROPOUT_RELOCK_UPDATES * update_blocks; b++) tick(0);
    error = offset * 16777216.0 - real'($signed(frq_est));
    $display("after the dropout frq_est %0d, error %.1f units (bound %.1f)", $signed(frq_est),
             error, RESIDUAL_BOUND);
    if (error > RESIDUAL_BOUND || -error > RESIDUAL_BOUND) begin
      errors++;
      $display("residual outside the bound after the dropout");
    end
  endtask

  // KC change case figures
  localparam int KC_CHANGE_FROM = 8;
  localparam int KC_CHANGE_SETTLE_UPDATES = 160;
  localparam int KC_CHANGE_JUDGE_UPDATES = 128;

  // Track a drift at one KC, commit the recommended KC and follow the lag averaged over an update
  task automatic run_kc_change();
    int  update_blocks;
    real per_update;
    real lag;
    real lag_sum;
    real worst;
    real old_per_update;
    real limit;
    update_blocks = 1 << KC_CHANGE_FROM;
    set_gains(KC_CHANGE_FROM, DRIFT_KP, DRIFT_KI);
    eq_tag[TAG_ALIGNED] = 1'b1;
    eq_tag[TAG_COMMIT]  = 1'b1;
    tick(0);
    eq_tag[TAG_COMMIT] = 1'b0;
    seq_frq_mode = FRQ_MODE_TRACK;

    // Pull in, then settle on the drift
    for (int b = 0; b < 16 * update_blocks; b++) tick(0);
    drift_per_symbol = drift_rate / ((real'(P) * 480.0e6) ** 2);
    drift_start = symbol_index;
    lag_sum = 0.0;
    for (int b = 0; b < KC_CHANGE_SETTLE_UPDATES * update_blocks; b++) begin
      if (b % (32 * update_blocks) == 0)
        $display("drift block %0d at KC %0d, frq_est %0d, drift word %0d", b, KC_CHANGE_FROM,
                 $signed(frq_est), $signed(dut.u_track.drift));
      if (b >= (KC_CHANGE_SETTLE_UPDATES - 1) * update_blocks)
        lag_sum += carrier_offset(symbol_index) * 16777216.0 - real'($signed(frq_est));
      tick(0);
    end
    $display("mean lag %.1f units over the last update at KC %0d", lag_sum / real'(update_blocks),
             KC_CHANGE_FROM);

    // Commit the new KC in mid-window
    set_gains(DRIFT_KC, DRIFT_KP, DRIFT_KI);
    for (int b = 0; b < update_blocks / 3; b++) tick(0);
    $display("commit KC %0d, drift word %0d", DRIFT_KC, $signed(dut.u_track.drift));
    eq_tag[TAG_COMMIT] = 1'b1;
    tick(0);
    eq_tag[TAG_COMMIT] = 1'b0;
    $display("drift word %0d after the commit", $signed(dut.u_track.drift));

    // Allow the shift of the half-window lead and the settled lag
    old_per_update = drift_per_symbol * real'(update_blocks * P) * 16777216.0;
    update_blocks = 1 << DRIFT_KC;
    per_update = drift_per_symbol * real'(update_blocks * P) * 16777216.0;
    limit = (old_per_update - per_update) / 2.0 + DRIFT_SETTLED_LAG;

    // Average the lag over every run of one window length
    worst = 0.0;
    for (int update = 0; update < KC_CHANGE_JUDGE_UPDATES; update++) begin
      lag_sum = 0.0;
      for (int b = 0; b < update_blocks; b++) begin
        lag_sum += carrier_offset(symbol_index) * 16777216.0 - real'($signed(frq_est));
        tick(0);
      end
      lag = lag_sum / real'(update_blocks);
      if (lag > worst) worst = lag;
      if (-lag > worst) worst = -lag;
      if (update % 8 == 0 || update < 4)
        $display("update %0d after the commit, mean lag %.1f units", update, lag);
    end
    $display("worst mean lag %.1f units after the commit (limit %.1f), drift %.2f then %.2f units per update",
             worst, limit, old_per_update, per_update);
    if (worst > limit) begin
      errors++;
      $display("lag above the half-window shift and the settled bound");
    end
  endtask


  // Coarse stage timing, counted from the first cycle of COARSE with every block contributing
  localparam int ENTRY_BLANK = 16;
  localparam int COARSE_BLANK = 32;
  localparam int CORDIC_DELAY = 16;
  localparam int SHORT_EXIT_DELAY = 2;
  localparam int SHORT_EXIT_LENGTH = 3;
  localparam real COARSE_TOLERANCE = 1.0e-3;

  // First cycle of COARSE, one cycle after the mode input changes
  longint coarse_start;

  // Run COARSE for a number of cycles from HOLD and report the word
  task automatic run_coarse(input int cycles, input string label);
    seq_frq_mode = FRQ_MODE_COARSE;
    coarse_start = cycle + 1;
    for (int b = 0; b < cycles; b++) begin
      if (b % 100 == 0) $display("%s block %0d, frq_est %0d", label, b, $signed(frq_est));
      tick(0);
    end
  endtask

  // Check the word against the carrier
  task automatic check_word(input real target, input real limit, input string label);
    estimate = real'($signed(frq_est)) / 16777216.0;
    $display("%s estimate %f cycles per symbol, offset %f", label, estimate, target);
    if (estimate - target > limit || target - estimate > limit) begin
      errors++;
      $display("%s estimate off by more than %f", label, limit);
    end
  endtask

  // Lock at one edge of the range, move the carrier to the other edge, then HOLD and COARSE again
  task automatic run_relock();
    set_gains(4, 2, 2);
    eq_tag = '0;
    eq_tag[TAG_VALID]  = 1'b1;
    eq_tag[TAG_COMMIT] = 1'b1;
    tick(0);
    eq_tag[TAG_COMMIT] = 1'b0;
    run_coarse(400, "first lock");
    check_word(offset, COARSE_TOLERANCE, "first lock");

    // Move the carrier across the range while the loop holds
    seq_frq_mode = FRQ_MODE_HOLD;
    repeat (40) tick(0);
    offset = -offset;
    $display("carrier moved to %f cycles per symbol, frq_est %0d", offset, $signed(frq_est));
    repeat (40) tick(0);

    // Relock from the word left at the old edge
    run_coarse(400, "relock");
    check_word(offset, COARSE_TOLERANCE, "relock");
  endtask

  // Leave COARSE for a few cycles while the stage C sum is in the CORDIC, then check that its
  // result never reaches the word after the return
  task automatic run_short_exit();
    int  window;
    longint passed;
    longint reentry;
    longint stage_a_move;
    longint stage_b_move;
    int  last;
    int  moves;
    set_gains(4, 2, 2);
    window = 1 << 4;
    eq_tag = '0;
    eq_tag[TAG_VALID]  = 1'b1;
    eq_tag[TAG_COMMIT] = 1'b1;
    tick(0);
    eq_tag[TAG_COMMIT] = 1'b0;

    // Run stages A and B and pass the stage C sum
    seq_frq_mode = FRQ_MODE_COARSE;
    coarse_start = cycle + 1;
    passed = coarse_start + ENTRY_BLANK + 3 * window + 2 * COARSE_BLANK;
    stage_a_move = -1;
    stage_b_move = -1;
    last = $signed(frq_est);
    while (cycle < passed + SHORT_EXIT_DELAY) begin
      tick(0);
      if ($signed(frq_est) != last) begin
        if (stage_a_move < 0) stage_a_move = cycle;
        else if (stage_b_move < 0) stage_b_move = cycle;
        last = $signed(frq_est);
      end
    end

    // Check the stage timing that the case relies on
    $display("stage A word in cycle %0d, stage B word in cycle %0d, expected %0d and %0d",
             stage_a_move, stage_b_move, coarse_start + ENTRY_BLANK + window + CORDIC_DELAY + 1,
             coarse_start + ENTRY_BLANK + 2 * window + COARSE_BLANK + CORDIC_DELAY + 1);
    if (stage_a_move != coarse_start + ENTRY_BLANK + window + CORDIC_DELAY + 1 ||
        stage_b_move != coarse_start + ENTRY_BLANK + 2 * window + COARSE_BLANK + CORDIC_DELAY + 1)
    begin
      errors++;
      $display("coarse stages not at the cycles of the specification");
    end
    $display("stage C sum passed in cycle %0d, frq_est %0d after stage B", passed,
             $signed(frq_est));
    check_word(offset, 4.0 * COARSE_TOLERANCE, "stage B");

    // Leave COARSE and come back before the stage C result is ready
    seq_frq_mode = FRQ_MODE_HOLD;
    repeat (SHORT_EXIT_LENGTH) tick(0);
    seq_frq_mode = FRQ_MODE_COARSE;
    reentry = cycle + 1;
    $display("COARSE entered again in cycle %0d, stage C result due in cycle %0d", reentry,
             passed + CORDIC_DELAY);
    if (reentry >= passed + CORDIC_DELAY) begin
      errors++;
      $display("return to COARSE too late for the case");
    end

    // Hold the cleared word until the first stage A result of the new entry
    moves = 0;
    repeat (2) tick(0);
    while (cycle <= reentry + ENTRY_BLANK + window + CORDIC_DELAY) begin
      if ($signed(frq_est) != 0) moves++;
      tick(0);
    end
    $display("%0d cycles with a nonzero word before the first stage A result", moves);
    if (moves != 0) begin
      errors++;
      $display("word moved before the first result of the new entry");
    end

    // Finish the three stages of the new entry
    while (cycle < reentry + 400) tick(0);
    check_word(offset, COARSE_TOLERANCE, "after the short exit");
  endtask

  // Pull in from a zero word with every TRACK window tainted by a saturated block
  task automatic run_tainted_pull();
    int update_blocks;
    int last;
    int first_move;
    int update;
    int pull_bound;
    real residual_units;
    update_blocks = 1 << DRIFT_KC;
    pull_bound = 32768 >> DRIFT_KP;
    residual_units = offset * 16777216.0;
    set_gains(DRIFT_KC, DRIFT_KP, DRIFT_KI);
    reg_stg_cfg[CFG_FMT_LSB+:2] = 2'(symbol_format);
    eq_tag = '0;
    eq_tag[TAG_VALID]   = 1'b1;
    eq_tag[TAG_ALIGNED] = 1'b1;
    eq_tag[TAG_COMMIT]  = 1'b1;
    tick(0);
    eq_tag[TAG_COMMIT] = 1'b0;
    ing_sat_eq = 1'b1;
    seq_frq_mode = FRQ_MODE_TRACK;
    $display("tainted pull-in, %s, residual %.0f units", format_name, residual_units);

    // Record the move of every update
    last = $signed(frq_est);
    first_move = 0;
    update = 0;
    for (int b = 0; b < 24 * update_blocks; b++) begin
      tick(0);
      if ($signed(frq_est) != last) begin
        if (update < 10)
          $display("update %0d, frq_est %0d, move %0d", update, $signed(frq_est),
                   $signed(frq_est) - last);
        if (update == 0) first_move = $signed(frq_est) - last;
        update++;
        last = $signed(frq_est);
      end
    end

    // The first move is the residual clipped to the QPSK bound and shifted by KP
    expected = residual_units >= 32767.0 ? real'(32767 >> DRIFT_KP) : residual_units / 2.0;
    $display("first move %0d, expected %.0f, bound %0d", first_move, expected, pull_bound);
    if (first_move > pull_bound || -first_move > pull_bound) begin
      errors++;
      $display("first move above the pull-in bound");
    end
    if (residual_units >= 32767.0 && first_move != 32767 >> DRIFT_KP) begin
      errors++;
      $display("first move is not the clipped step");
    end
    if (residual_units < 32767.0 &&
        (real'(first_move) - expected > 64.0 || expected - real'(first_move) > 64.0)) begin
      errors++;
      $display("first move differs from the unclipped step");
    end
    ing_sat_eq = 1'b0;
    check_word(offset, 2.0e-5, "tainted pull-in");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("offset=%f", offset));
    void'($value$plusargs("noise=%f", noise));
    void'($value$plusargs("step=%f", block_step));
    void'($value$plusargs("format=%s", format_name));
    void'($value$plusargs("gain=%f", level_gain));
    void'($value$plusargs("drift=%f", drift_rate));
    void'($value$plusargs("esn0=%f", esn0_db));
    case (format_name)
      "qam16": begin
        symbol_format = FMT_QAM16;
        format_level = 1;
        grid = GRID_QAM16;
      end
      "qam32": begin
        symbol_format = FMT_QAM32;
        format_level = 2;
        grid = GRID_QAM32;
      end
      "qam64": begin
        symbol_format = FMT_QAM64;
        format_level = 3;
        grid = GRID_QAM64;
      end
      default: begin
        symbol_format = FMT_QPSK;
        format_level = 0;
        grid = GRID_QPSK;
      end
    endcase
    process::self().srandom(seed);

    // Set the noise from Es/N0 and the pilot level from the mean energy of the format
    pilot_level = $sqrt(real'(format_energy(symbol_format)) / 2.0);
    if (esn0_db >= 0.0)
      noise = grid * level_gain *
          $sqrt(real'(format_energy(symbol_format)) / (2.0 * (10.0 ** (esn0_db / 10.0))));
    qpsk_pilots = test_name == "wander" || test_name == "tainted_pull";
    model = msl_freq_model_new(P);
    $display("tb_freq: P = %0d, test %s, seed %0d, offset %f, %s at gain %f", P, test_name, seed,
             offset, format_name, level_gain);

    // Reset
    rst_n = 1'b0;
    repeat (4) tick(1);
    rst_n  = 1'b1;
    eq_tag = '0;
    repeat (3) tick(1);

    if (test_name == "wander") begin
      run_wander();
    end else if (test_name == "relock") begin
      run_relock();
    end else if (test_name == "short_exit") begin
      run_short_exit();
    end else if (test_name == "tainted_pull") begin
      run_tainted_pull();
    end else if (test_name == "random") begin
      // Random tags, modes and gains, checked against the model
      blocks = 6000;
      for (int b = 0; b < blocks; b++) begin
        eq_tag = '0;
        eq_tag[TAG_VALID] = ($urandom_range(9, 0) != 0);
        eq_tag[TAG_ALIGNED] = ($urandom_range(7, 0) != 0);
        if ($urandom_range(199, 0) == 0) begin
          eq_tag[TAG_COMMIT] = 1'b1;
          set_gains($urandom_range(12, 0), $urandom_range(12, 0), $urandom_range(16, 0));
          reg_stg_cfg[CFG_FMT_LSB+:2] = 2'($urandom_range(3, 0));
        end
        if ($urandom_range(299, 0) == 0) seq_frq_mode = 2'($urandom_range(3, 0));
        if (b % 1000 == 0) $display("block %0d, mode %0d, errors %0d", b, seq_frq_mode, errors);
        rst_n = !(b >= 3000 && b < 3003);
        if (b == 3000) $display("reset in mid-traffic");
        if (b % 2 == 0) tick(1);
        else begin
          offset = 0.08 * (real'($urandom_range(2000, 0)) / 1000.0 - 1.0);
          tick(0);
        end
      end
    end else begin
      // Acquire with the coarse estimator
      set_gains(symbol_format == FMT_QPSK ? 4 : 10, 2, 2);
      reg_stg_cfg[CFG_FMT_LSB+:2] = 2'(symbol_format);
      eq_tag = '0;
      eq_tag[TAG_VALID] = 1'b1;
      eq_tag[TAG_COMMIT] = 1'b1;
      tick(0);
      eq_tag[TAG_COMMIT] = 1'b0;
      seq_frq_mode = FRQ_MODE_COARSE;
      // Run the three coarse stages, 3 windows of 2^KC blocks and their blank cycles
      for (int b = 0; b < (symbol_format == FMT_QPSK ? 400 : 3400); b++) begin
        if (b % 100 == 0) $display("coarse block %0d, frq_est %0d", b, $signed(frq_est));
        tick(0);
      end
      estimate  = real'($signed(frq_est)) / 16777216.0;
      // Accept the coarse word anywhere well inside the pilot tracking range of 1/256 cycle per symbol.
      // A dense format keeps few pairs, so its word is allowed half that range.
      tolerance = symbol_format == FMT_QPSK ? 1.0e-3 : 2.0e-3;
      $display("coarse estimate %f cycles per symbol, offset %f", estimate, offset);
      if (estimate - offset > tolerance || offset - estimate > tolerance) begin
        errors++;
        $display("coarse estimate off by more than %f", tolerance);
      end

      if (test_name == "drift") run_drift();
      if (test_name == "dropout") run_dropout();
      if (test_name == "kc_change") run_kc_change();

      if (test_name == "track" || test_name == "steps") begin
        // Track on aligned blocks, with a phase step at every block boundary in the steps test
        eq_tag[TAG_ALIGNED] = 1'b1;
        seq_frq_mode = FRQ_MODE_TRACK;

        // Commit 32QAM for the outlier clip of the steps test, keeping QPSK points
        if (test_name == "steps") begin
          reg_stg_cfg[CFG_FMT_LSB+:2] = FMT_QAM32;
          eq_tag[TAG_COMMIT] = 1'b1;
          tick(0);
          eq_tag[TAG_COMMIT] = 1'b0;
        end
        blocks = test_name == "steps" ? 2100 : 1500;
        for (int b = 0; b < blocks; b++) begin
          if (b % 300 == 0) $display("track block %0d, frq_est %0d", b, $signed(frq_est));

          // Add a burst of four strong blocks with a pilot offset in the steps test
          if (test_name == "steps" && b == 1000) begin
            $display("outlier burst at track block %0d", b);
            burst_gain   = 2.0;
            burst_offset = 0.003;
          end
          if (b == 1004) begin
            burst_gain   = 1.0;
            burst_offset = 0.0;
          end

          last_est = $signed(frq_est);
          tick(0);
          if (b > 1000 && test_name == "track") check_continuity();
          if (b >= 1000 && test_name == "steps") begin
            int move;
            move = $signed(frq_est) - last_est;
            if (move < 0) move = -move;
            if (move > largest_move) largest_move = move;
          end
        end

        // A clipped residual of 32QAM moves the word by at most 8192 >> KI in hold, plus the
        // drift word, which the two windows the burst can reach raise by 8192 >> (2 KI + 2) each
        if (test_name == "steps") begin
          $display("largest word move after the burst %0d, clip limit 2304", largest_move);
          if (largest_move > 2304) begin
            errors++;
            $display("word moved by more than the clipped residual allows");
          end
          if (largest_move < 2000) begin
            errors++;
            $display("burst did not reach the clip");
          end
        end

        // Only the pair across a boundary sees a step there, and it exists at P = 32 alone
        expected = offset + (SUB_BLOCKS == 1 ? block_step / real'(P) : 0.0);
        estimate = real'($signed(frq_est)) / 16777216.0;
        $display("track estimate %f cycles per symbol, expected %f, worst block-edge step %f turn",
                 estimate, expected, worst_jump);
        if (estimate - expected > 2.0e-5 || expected - estimate > 2.0e-5) begin
          errors++;
          $display("tracking estimate off by more than 2e-5");
        end
        if (worst_jump > 0.004) begin
          errors++;
          $display("phase step at a block edge above 0.004 turn");
        end
      end
    end

    $display("%0d blocks compared, %0d mismatches", checked_blocks, errors);
    if (checked_blocks == 0) $display("TEST FAILED: nothing compared");
    else if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
