// Dispersion compensation unit testbench

module tb_cdc;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"
  `include "msl_model.svh"

  localparam integer WORDS = 2 * S;
  localparam integer TED_HALF = (P + 9) / 10 + 11;
  localparam integer LAT_TED = 3 * LOG2_NFFT + 7 + $clog2(4 * TED_HALF + 2);
  localparam integer LAT_BANK = 3 * LOG2_NFFT + 1;
  localparam integer WATCHDOG = 20000;
  localparam real PI = 3.141592653589793;

  // Stimulus styles
  localparam integer STYLE_UNIFORM = 0;
  localparam integer STYLE_GAUSS = 1;
  localparam integer STYLE_FULL = 2;

  bit clk = 0;
  logic rst_n = 0;
  logic [W_SMP_BUS-1:0] tim_x = '0;
  logic [W_SMP_BUS-1:0] tim_y = '0;
  logic [W_TAG-1:0] tim_tag = '0;
  logic [W_CFG-1:0] reg_stg_cfg = '0;
  logic reg_cd_wr_en = 0;
  logic reg_cd_wr_bank = 0;
  logic [LOG2_NFFT-1:0] reg_cd_wr_addr = '0;
  logic [2*W_COEF-1:0] reg_cd_wr_data = '0;
  wire [W_SMP_BUS-1:0] cdc_x;
  wire [W_SMP_BUS-1:0] cdc_y;
  wire [W_TAG-1:0] cdc_tag;
  wire [W_TED-1:0] cdc_ted;
  wire cdc_ted_valid;
  wire cdc_bank_active;

  msl_cdc dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tim_x          (tim_x),
      .tim_y          (tim_y),
      .tim_tag        (tim_tag),
      .reg_stg_cfg    (reg_stg_cfg),
      .reg_cd_wr_en   (reg_cd_wr_en),
      .reg_cd_wr_bank (reg_cd_wr_bank),
      .reg_cd_wr_addr (reg_cd_wr_addr),
      .reg_cd_wr_data (reg_cd_wr_data),
      .cdc_x          (cdc_x),
      .cdc_y          (cdc_y),
      .cdc_tag        (cdc_tag),
      .cdc_ted        (cdc_ted),
      .cdc_ted_valid  (cdc_ted_valid),
      .cdc_bank_active(cdc_bank_active)
  );

  always #5 clk = ~clk;

  chandle model;
  int seed;
  int cycle;
  int since_reset;
  int errors;
  int data_checks;
  int ted_checks;
  int swaps;
  int pass_checks;
  int style;
  int pre_rate;
  int bank_override = -1;
  logic rst_next = 0;
  int bank_a[2*NFFT];
  int bank_b[2*NFFT];
  logic [W_SMP_BUS-1:0] sent_x[$];

  // Own record of the bank select and the stimulus of each block
  int select_line[$];
  int select_now;
  bit full_before;
  int bank_changes;
  int burst_swaps;
  int burst_swaps_inside;

  // Pending coefficient writes, one per cycle
  int write_bank[$];
  int write_addr[$];
  int write_data[$];

  function automatic int clip(int value, int bits);
    int top = (1 << (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic int gauss(int sigma);
    int sum = 0;
    for (int i = 0; i < 12; i++) sum += $urandom_range(0, 4095);
    return ((sum - 6 * 4095) * sigma) / 4095;
  endfunction

  function automatic int sample(int kind);
    case (kind)
      STYLE_GAUSS: return clip(gauss(120), W_SMP);
      STYLE_FULL: return $urandom_range(0, 1) ? 511 : -512;
      default: return $urandom_range(0, 1023) - 512;
    endcase
  endfunction

  // Dispersion bank with a centred impulse response
  task automatic make_bank(output int coef[2*NFFT], input real theta);
    real nu;
    real phase;
    for (int k = 0; k < NFFT; k++) begin
      nu = (k < NFFT / 2) ? real'(k) / NFFT : real'(k) / NFFT - 1.0;
      phase = theta * nu * nu - 2.0 * PI * nu * (S / 2);
      coef[2*k] = clip($rtoi($floor(16384.0 * $cos(phase) + 0.5)), W_COEF);
      coef[2*k+1] = clip($rtoi($floor(16384.0 * $sin(phase) + 0.5)), W_COEF);
    end
  endtask

  task automatic queue_bank(input int bank, input int coef[2*NFFT]);
    for (int k = 0; k < NFFT; k++) begin
      write_bank.push_back(bank);
      write_addr.push_back(k);
      write_data.push_back({coef[2*k+1][15:0], coef[2*k][15:0]});
    end
  endtask

  // Drive one cycle of inputs and check the outputs against the model
  task automatic step();
    int model_x[WORDS];
    int model_y[WORDS];
    int in_x[WORDS];
    int in_y[WORDS];
    int model_tag;
    int model_ted;
    int model_ted_valid;
    int model_bank;
    int mismatches;
    logic [W_TAG-1:0] tag;

    @(negedge clk);
    rst_n = rst_next;
    for (int i = 0; i < WORDS; i++) begin
      in_x[i] = sample(style);
      in_y[i] = sample(style);
      tim_x[i*W_SMP+:W_SMP] = W_SMP'(in_x[i]);
      tim_y[i*W_SMP+:W_SMP] = W_SMP'(in_y[i]);
    end
    tag = W_TAG'($urandom);
    tag[TAG_VALID] = ($urandom_range(0, 9) != 0);
    tag[TAG_PRE] = (pre_rate != 0) && ($urandom_range(1, pre_rate) == 1);
    tim_tag = tag;
    for (int w = 0; w < W_CFG; w += 32) reg_stg_cfg[w+:32] = $urandom;
    if (bank_override >= 0) reg_stg_cfg[CFG_CD_BANK_LSB] = bank_override[0];
    if (write_addr.size() != 0 && $urandom_range(0, 7) != 0) begin
      reg_cd_wr_en   = 1'b1;
      reg_cd_wr_bank = write_bank.pop_front();
      reg_cd_wr_addr = write_addr.pop_front();
      reg_cd_wr_data = write_data.pop_front();
    end else begin
      reg_cd_wr_en   = 1'b0;
      reg_cd_wr_bank = $urandom;
      reg_cd_wr_addr = $urandom;
      reg_cd_wr_data = $urandom;
    end
    if (rst_n && tim_tag[TAG_PRE]) swaps++;
    track_select();

    msl_cdc_model_step(model, int'(rst_n), in_x, in_y, int'(tim_tag), reg_stg_cfg,
                       int'(reg_cd_wr_en), int'(reg_cd_wr_bank), int'(reg_cd_wr_addr),
                       int'(reg_cd_wr_data), model_x, model_y, model_tag, model_ted,
                       model_ted_valid, model_bank);

    #1;
    if (cycle >= 2) begin
      if (int'(cdc_tag) != model_tag) fail_once($sformatf("cdc_tag %h, model %h", cdc_tag, model_tag));
      if (int'(cdc_ted_valid) != model_ted_valid) fail_once("cdc_ted_valid differs");
      if (int'(cdc_bank_active) != model_bank) fail_once($sformatf("cdc_bank_active %0d, model %0d", cdc_bank_active, model_bank));
    end
    if (rst_n && since_reset >= L_CDC) begin
      mismatches = 0;
      for (int i = 0; i < WORDS; i++) begin
        if (int'($signed(cdc_x[i*W_SMP+:W_SMP])) != model_x[i]) mismatches++;
        if (int'($signed(cdc_y[i*W_SMP+:W_SMP])) != model_y[i]) mismatches++;
      end
      if (mismatches != 0)
        fail_once($sformatf("%0d sample words differ, word 0 x rtl %0d model %0d", mismatches,
                            int'($signed(cdc_x[W_SMP-1:0])), model_x[0]));
      data_checks++;
    end
    if (rst_n && since_reset >= LAT_TED) begin
      if (cdc_ted != W_TED'(model_ted))
        fail_once($sformatf("cdc_ted %0d, model %0d", $signed(cdc_ted), $signed(W_TED'(model_ted))));
      ted_checks++;
    end
    check_pass_through();
    check_bank();

    sent_x.push_back(tim_tag[TAG_VALID] ? tim_x : '0);
    if (sent_x.size() > L_CDC) void'(sent_x.pop_front());
    if (rst_n) since_reset++;
    else since_reset = 0;
    cycle++;
  endtask

  // Follow the select of every block and count swaps inside full-scale bursts
  task automatic track_select();
    int select_old = select_now;
    bit full_now = (style == STYLE_FULL);
    if (!rst_n) begin
      select_now = 0;
      select_line.delete();
    end else if (tim_tag[TAG_PRE]) select_now = int'(reg_stg_cfg[CFG_CD_BANK_LSB]);
    if (rst_n && select_now != select_old && full_now) begin
      burst_swaps++;
      if (full_before) burst_swaps_inside++;
    end
    full_before = full_now;
  endtask

  // Check the reported bank against the select of its block, without the model
  logic last_bank;
  task automatic check_bank();
    int expected = (select_line.size() >= LAT_BANK) ? select_line[LAT_BANK-1] : 0;
    if (cycle >= 2 && rst_n && int'(cdc_bank_active) != expected)
      fail_once($sformatf("cdc_bank_active %0d, select of its block %0d", cdc_bank_active, expected));
    if (cycle >= 2 && cdc_bank_active != last_bank) bank_changes++;
    last_bank = cdc_bank_active;
    select_line.push_front(select_now);
    if (select_line.size() > LAT_BANK) void'(select_line.pop_back());
  endtask

  // With both banks at reset the unit is a delay, checked without the model.
  // The limits follow the rounding noise of the two transforms: the inverse adds about
  // sqrt(N/24) and a forward error of 1 LSB rms adds sqrt(N) 32nds of a sample per component.
  bit identity;
  real pass_square;
  int pass_words;
  int pass_peak;
  task automatic check_pass_through();
    logic [W_SMP_BUS-1:0] old;
    real noise = $sqrt(NFFT / 24.0 + NFFT) / 32.0;
    real peak_limit = 0.5 + 8.0 * noise;
    if (!identity || !rst_n || since_reset < L_CDC + 1 || sent_x.size() < L_CDC) return;
    old = sent_x[0];
    for (int i = 0; i < WORDS; i++) begin
      int diff = int'($signed(cdc_x[i*W_SMP+:W_SMP])) - int'($signed(old[i*W_SMP+:W_SMP]));
      if (diff < 0) diff = -diff;
      if (diff > pass_peak) pass_peak = diff;
      pass_square += diff * diff;
      pass_words++;
      if (diff > peak_limit)
        fail_once($sformatf("identity bank: word %0d out %0d, in %0d, limit %.2f", i,
                            $signed(cdc_x[i*W_SMP+:W_SMP]), $signed(old[i*W_SMP+:W_SMP]), peak_limit));
    end
    pass_checks++;
  endtask

  task automatic report_pass_through();
    real noise = $sqrt(NFFT / 24.0 + NFFT) / 32.0;
    real rms_limit = 2.0 * $sqrt(noise * noise + 1.0 / 12.0);
    real rms = (pass_words == 0) ? 0.0 : $sqrt(pass_square / pass_words);
    $display("tb_cdc: %0d pass-through blocks, worst error %0d, rms %.3f (limit %.3f)", pass_checks,
             pass_peak, rms, rms_limit);
    if (pass_checks == 0) fail_once("no pass-through block was checked");
    if (rms > rms_limit) fail_once("pass-through rms error above its limit");
  endtask

  int reported;
  task automatic fail_once(input string message);
    errors++;
    if (reported < 10) $display("tb_cdc: cycle %0d: %s", cycle, message);
    reported++;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain_writes();
    while (write_addr.size() != 0) step();
  endtask

  initial begin
    int point;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_cdc: P = %0d, N = %0d, L_CDC = %0d, detector latency %0d, seed %0d", P, NFFT,
             L_CDC, LAT_TED, seed);
    model = msl_cdc_model_new(P);
    make_bank(bank_a, PI * S / 4.0);
    make_bank(bank_b, -PI * S / 6.0);

    // Reset, then traffic through the identity banks
    $display("tb_cdc: reset and identity traffic");
    identity = 1;
    style = STYLE_UNIFORM;
    pre_rate = 0;
    run(4);
    rst_next = 1;
    run(L_CDC + 120);
    report_pass_through();

    // Load bank 1 under traffic and swap to it
    $display("tb_cdc: load bank 1 and swap");
    style = STYLE_GAUSS;
    queue_bank(1, bank_a);
    drain_writes();
    report_pass_through();
    identity = 0;
    force_pre(1);
    run(L_CDC + 40);

    // Load bank 0 and swap back during full-scale bursts
    $display("tb_cdc: load bank 0 and swap during a full-scale burst");
    queue_bank(0, bank_b);
    drain_writes();
    style = STYLE_FULL;
    run(10);
    force_pre(0);
    run(10);
    style = STYLE_GAUSS;
    run(5);
    style = STYLE_FULL;
    run(4);
    force_pre(1);
    run(12);
    style = STYLE_GAUSS;
    run(L_CDC + 20);

    // Random swaps and writes to both banks, full-range coefficients
    $display("tb_cdc: random swaps and writes");
    style = STYLE_UNIFORM;
    pre_rate = 6;
    for (int i = 0; i < 300; i++) begin
      write_bank.push_back($urandom_range(0, 1));
      write_addr.push_back($urandom_range(0, NFFT - 1));
      write_data.push_back((i % 5 == 0) ? $urandom : {16'(gauss(9000)), 16'(gauss(9000))});
    end
    run(350);
    pre_rate = 0;

    // Reset in mid-traffic, with writes during and right after it
    $display("tb_cdc: reset in mid-traffic");
    style = STYLE_GAUSS;
    queue_bank(1, bank_b);
    point = $urandom_range(20, 60);
    run(point);
    rst_next = 0;
    run(3);
    rst_next = 1;
    queue_bank(0, bank_a);
    run(NFFT / 2);
    force_pre(0);
    run(L_CDC + 30);

    $display("tb_cdc: %0d cycles, %0d blocks and %0d detector values compared, %0d swaps", cycle,
             data_checks, ted_checks, swaps);
    $display("tb_cdc: %0d bank changes at the multiplier, %0d swaps in full-scale blocks, %0d of them with a full-scale block before",
             bank_changes, burst_swaps, burst_swaps_inside);
    if (data_checks == 0 || ted_checks == 0) fail_once("nothing compared");
    if (bank_changes < 3) fail_once("fewer than three bank changes reached the multiplier");
    if (burst_swaps_inside == 0) fail_once("no swap inside a full-scale burst");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches with the model", errors);
    $finish;
  end

  // Send one TAG_PRE with the given staged bank
  task automatic force_pre(input int bank);
    int saved = pre_rate;
    pre_rate = 1;
    bank_override = bank;
    step();
    bank_override = -1;
    pre_rate = saved;
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
