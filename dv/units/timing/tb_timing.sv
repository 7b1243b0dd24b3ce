// Timing unit testbench

module tb_timing;

  timeunit 1ns; timeprecision 1ps;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"
  `include "msl_model.svh"

  localparam int WATCHDOG = 20000;
  localparam int MARK_X = 5;
  localparam int MARK_Y = S / 2 + 3;

  bit clk = 1'b0;
  logic rst_n;
  logic [W_SMP_BUS-1:0] ing_x;
  logic [W_SMP_BUS-1:0] ing_y;
  logic ing_valid;
  logic [W_CFG-1:0] reg_stg_cfg;
  logic seq_tim_apply;
  logic [W_TAG-1:0] seq_tag;
  logic seq_tim_loop_en;
  logic [W_TDLY-1:0] seq_delay_adj;
  logic seq_delay_adj_en;
  logic [W_TDLY-1:0] reg_tim_delay;
  logic [W_TPH-1:0] reg_tim_phase;
  logic reg_tim_load;
  logic [W_TED-1:0] cdc_ted;
  logic cdc_ted_valid;
  wire [W_SMP_BUS-1:0] tim_x;
  wire [W_SMP_BUS-1:0] tim_y;
  wire [W_TAG-1:0] tim_tag;
  wire [W_FCORR-1:0] tim_freq_corr;
  wire tim_range_err;
  wire [W_STATUS-1:0] tim_status;

  msl_timing dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ing_x           (ing_x),
      .ing_y           (ing_y),
      .ing_valid       (ing_valid),
      .reg_stg_cfg     (reg_stg_cfg),
      .seq_tim_apply   (seq_tim_apply),
      .seq_tag         (seq_tag),
      .seq_tim_loop_en (seq_tim_loop_en),
      .seq_delay_adj   (seq_delay_adj),
      .seq_delay_adj_en(seq_delay_adj_en),
      .reg_tim_delay   (reg_tim_delay),
      .reg_tim_phase   (reg_tim_phase),
      .reg_tim_load    (reg_tim_load),
      .cdc_ted         (cdc_ted),
      .cdc_ted_valid   (cdc_ted_valid),
      .tim_x           (tim_x),
      .tim_y           (tim_y),
      .tim_tag         (tim_tag),
      .tim_freq_corr   (tim_freq_corr),
      .tim_range_err   (tim_range_err),
      .tim_status      (tim_status)
  );

  always #1 clk = ~clk;

  chandle model;
  int cycle = 0;
  int since_reset = 0;
  int errors = 0;
  int compared = 0;
  int directed = 0;
  int seed = 1;
  int in_x[2*S];
  int in_y[2*S];
  int exp_x[2*S];
  int exp_y[2*S];
  int exp_tag;
  int exp_freq;
  int exp_range;
  int exp_status;

  function automatic int dut_smp(input logic [W_SMP_BUS-1:0] bus, input int index);
    return int'($signed(bus[index*W_SMP+:W_SMP]));
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors < 12) $display("cycle %0d: %s", cycle, what);
  endtask

  // Markers in X real and Y imaginary, every block alike
  task automatic fill_marker();
    for (int k = 0; k < 2 * S; k++) begin
      in_x[k] = 0;
      in_y[k] = 0;
    end
    in_x[2*MARK_X]   = 100;
    in_y[2*MARK_Y+1] = -50;
  endtask

  task automatic fill_random();
    for (int k = 0; k < 2 * S; k++) begin
      in_x[k] = $urandom_range(0, 700) - 350;
      in_y[k] = $urandom_range(0, 700) - 350;
    end
  endtask

  task automatic drive_samples();
    for (int k = 0; k < 2 * S; k++) begin
      ing_x[k*W_SMP+:W_SMP] = W_SMP'(in_x[k]);
      ing_y[k*W_SMP+:W_SMP] = W_SMP'(in_y[k]);
    end
  endtask

  task automatic check_cycle();
    #0.1;
    drive_samples();
    msl_timing_model_step(
        model, int'(rst_n), in_x, in_y, int'(ing_valid), reg_stg_cfg, int'(seq_tim_apply),
        int'(seq_tag), int'(seq_tim_loop_en), int'($signed(seq_delay_adj)), int'(seq_delay_adj_en),
        int'($signed(reg_tim_delay)), int'(reg_tim_phase), int'(reg_tim_load), int'($signed(cdc_ted
        )), int'(cdc_ted_valid), exp_x, exp_y, exp_tag, exp_freq, exp_range, exp_status);
    if (int'(tim_tag) != exp_tag) fail($sformatf("tag %0h, model %0h", tim_tag, exp_tag));
    if (tim_freq_corr != W_FCORR'(exp_freq))
      fail($sformatf("freq_corr %0d, model %0d", $signed(tim_freq_corr), exp_freq));
    if (int'(tim_range_err) != exp_range)
      fail($sformatf("range_err %0d, model %0d", tim_range_err, exp_range));
    if (tim_status != W_STATUS'(exp_status))
      fail($sformatf("status %0h, model %0h", tim_status, exp_status));
    if (rst_n && since_reset >= L_TIM + 2) begin
      compared++;
      for (int k = 0; k < 2 * S; k++) begin
        if (dut_smp(tim_x, k) != exp_x[k] || dut_smp(tim_y, k) != exp_y[k])
          fail($sformatf(
               "word %0d: x %0d y %0d, model x %0d y %0d",
               k,
               dut_smp(
                   tim_x, k
               ),
               dut_smp(
                   tim_y, k
               ),
               exp_x[k],
               exp_y[k]
               ));
      end
    end
  endtask

  task automatic next_cycle();
    check_cycle();
    @(posedge clk);
    cycle++;
    since_reset = rst_n ? since_reset + 1 : 0;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    @(negedge clk);
    seq_tim_apply = 1'b0;
    seq_delay_adj_en = 1'b0;
    reg_tim_load = 1'b0;
    cdc_ted_valid = 1'b0;
    seq_tag = W_TAG'($urandom());
  endtask

  function automatic int wrap_lane(input int index);
    return ((index % S) + S) % S;
  endfunction

  // Marker positions for an integer delay with zero phase
  task automatic expect_marker(input int delay);
    int pos_x = wrap_lane(MARK_X + delay);
    int pos_y = wrap_lane(MARK_Y + delay);
    directed++;
    if (dut_smp(
            tim_x, 2 * pos_x
        ) != 100 || dut_smp(
            tim_y, 2 * pos_y + 1
        ) != -50 || dut_smp(
            tim_x, 2 * wrap_lane(pos_x + 1)
        ) != 0 || dut_smp(
            tim_x, 2 * wrap_lane(pos_x - 1)
        ) != 0)
      fail($sformatf("marker for D=%0d not at lane %0d", delay, pos_x));
  endtask

  task automatic expect_status_delay(input int delay);
    directed++;
    if (int'($signed(tim_status[25:16])) != delay)
      fail($sformatf("status D %0d, expected %0d", $signed(tim_status[25:16]), delay));
  endtask

  // Load a delay and watch it take effect on block c + 3
  task automatic load_and_check(input int old_delay, input int delay);
    reg_tim_delay = W_TDLY'(delay);
    reg_tim_phase = '0;
    reg_tim_load  = 1'b1;
    next_cycle();
    repeat (3) next_cycle();
    expect_status_delay(old_delay);
    next_cycle();
    expect_status_delay(delay);
    repeat (6) next_cycle();
    expect_marker(old_delay);
    next_cycle();
    expect_marker(delay);
  endtask

  // Load near an edge, step past it and expect delay zero with the loaded phase
  task automatic range_step(input int delay, input logic [15:0] phase, input int step);
    reg_tim_delay = W_TDLY'(delay);
    reg_tim_phase = phase;
    reg_tim_load  = 1'b1;
    repeat (6) next_cycle();
    expect_status_delay(delay);
    seq_delay_adj = W_TDLY'(step);
    seq_delay_adj_en = 1'b1;
    repeat (4) next_cycle();
    directed++;
    if (tim_range_err !== 1'b1) fail($sformatf("no range error for D=%0d step %0d", delay, step));
    next_cycle();
    expect_status_delay(0);
    directed++;
    if (tim_status[15:0] !== phase)
      fail($sformatf("phase %0h after the restart, expected %0h", tim_status[15:0], phase));
    reg_tim_phase = '0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_timing: P=%0d S=%0d L_TIM=%0d seed=%0d", P, S, L_TIM, seed);
    model = msl_timing_model_new(P);
    reg_stg_cfg = '0;
    seq_tim_apply = 1'b0;
    seq_tag = '0;
    seq_tim_loop_en = 1'b0;
    seq_delay_adj = '0;
    seq_delay_adj_en = 1'b0;
    reg_tim_delay = '0;
    reg_tim_phase = '0;
    reg_tim_load = 1'b0;
    cdc_ted = '0;
    cdc_ted_valid = 1'b0;
    ing_valid = 1'b1;
    fill_marker();
    rst_n = 1'b0;
    @(negedge clk);
    repeat (3) next_cycle();
    rst_n = 1'b1;

    // Integer delay loads move the marker
    $display("phase 1: integer delay loads");
    repeat (L_TIM + 4) next_cycle();
    expect_marker(0);
    load_and_check(0, 17);
    load_and_check(17, S - 1);
    load_and_check(S - 1, S + 31);
    load_and_check(S + 31, -32);

    // Half-sample phase spreads the marker over four samples
    $display("phase 2: fractional phase");
    reg_tim_delay = W_TDLY'(3);
    reg_tim_phase = 16'h8000;
    reg_tim_load  = 1'b1;
    repeat (L_TIM + 5) next_cycle();
    directed++;
    if (dut_smp(
            tim_x, 2 * (MARK_X + 2)
        ) != -12 || dut_smp(
            tim_x, 2 * (MARK_X + 3)
        ) != 63 || dut_smp(
            tim_x, 2 * (MARK_X + 4)
        ) != 63 || dut_smp(
            tim_x, 2 * (MARK_X + 5)
        ) != -12)
      fail("half-sample response of the marker");

    // Check a load past the range, which restarts the delay at zero
    $display("phase 3: range limits");
    reg_tim_delay = W_TDLY'(S + 40);
    reg_tim_load  = 1'b1;
    next_cycle();
    repeat (3) next_cycle();
    directed++;
    if (tim_range_err !== 1'b1) fail("range error missing after a load past the range");
    next_cycle();
    directed++;
    if (tim_range_err !== 1'b0) fail("range error longer than one cycle");
    expect_status_delay(0);
    seq_delay_adj = W_TDLY'(-5);
    seq_delay_adj_en = 1'b1;
    repeat (6) next_cycle();
    expect_status_delay(-5);

    // Push past each edge with an adjustment and keep the phase
    $display("phase 3b: adjustments past the edges keep the phase");
    range_step(S + 30, 16'h4000, 5);
    range_step(-30, 16'h2c00, -6);

    // One TED step with new gains from the same cycle
    $display("phase 4: TED steps and frequency correction");
    reg_tim_delay = W_TDLY'(10);
    reg_tim_phase = '0;
    reg_tim_load  = 1'b1;
    repeat (8) next_cycle();
    reg_stg_cfg[CFG_TIM_KP_LSB+:W_GAIN] = W_GAIN'(4);
    reg_stg_cfg[CFG_TIM_KI_LSB+:W_GAIN] = W_GAIN'(2);
    seq_tim_apply = 1'b1;
    seq_tim_loop_en = 1'b1;
    cdc_ted = W_TED'(16 * 65536);
    cdc_ted_valid = 1'b1;
    repeat (3) next_cycle();
    directed++;
    if (int'($signed(tim_freq_corr)) != -(16 * 65536 / 4))
      fail("frequency correction step");
    repeat (2) next_cycle();
    expect_status_delay(9);
    seq_tim_loop_en = 1'b0;
    cdc_ted = W_TED'(-(16 * 65536));
    cdc_ted_valid = 1'b1;
    repeat (6) next_cycle();
    expect_status_delay(9);

    // Random traffic against the model
    $display("phase 5: random traffic against the model");
    for (int block = 0; block < 400; block++) begin
      int pick = $urandom_range(0, 99);
      fill_random();
      seq_tim_loop_en = (block % 150) < 120;
      cdc_ted = W_TED'($urandom_range(0, 1 << 22) - (1 << 21));
      cdc_ted_valid = pick < 50;
      if (pick == 60) begin
        reg_stg_cfg[CFG_TIM_KP_LSB+:W_GAIN] = W_GAIN'($urandom_range(4, 20));
        reg_stg_cfg[CFG_TIM_KI_LSB+:W_GAIN] = W_GAIN'($urandom_range(6, 24));
        seq_tim_apply = 1'b1;
      end
      if (pick == 61 || pick == 62) begin
        reg_tim_delay = W_TDLY'($urandom_range(0, S + 80) - 40);
        reg_tim_phase = W_TPH'($urandom());
        reg_tim_load  = 1'b1;
      end
      if (pick >= 63 && pick < 66) begin
        seq_delay_adj = W_TDLY'($urandom_range(0, 12) - 6);
        seq_delay_adj_en = 1'b1;
      end
      if (block == 300) begin
        $display("phase 6: reset in mid-traffic");
        rst_n = 1'b0;
      end
      if (block == 302) begin
        rst_n = 1'b1;
        reg_tim_delay = W_TDLY'(7);
        reg_tim_phase = 16'h1234;
        reg_tim_load = 1'b1;
        seq_tim_loop_en = 1'b1;
        cdc_ted_valid = 1'b1;
        seq_tim_apply = 1'b1;
      end
      next_cycle();
      if (block % 100 == 99)
        $display("  block %0d, %0d cycles compared, %0d errors", block, compared, errors);
    end

    $display("tb_timing: %0d cycles compared with the model, %0d directed checks", compared,
             directed);
    if (errors == 0 && compared > 300) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
