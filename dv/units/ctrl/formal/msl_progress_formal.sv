// Formal harness for the acquisition bound

module msl_progress_formal (
`include "msl_seq_ports.svh"
);

`include "msl_seq_dut.svh"

  localparam integer STEPS = 8;
  localparam integer W_RUN = 20;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CD = 4'd1;
  localparam [3:0] ST_TIM = 4'd2;
  localparam [3:0] ST_LOCKED = 4'd9;

  // Sum TIMEOUT + 1 from each step to the last timed step
  logic [W_RUN-1:0] rest[1:STEPS+1];
  integer step;
  always @(*) begin
    rest[STEPS+1] = '0;
    for (step = STEPS; step >= 1; step = step - 1)
      rest[step] = rest[step+1] + W_RUN'(reg_step_cfg[(step-1)*32+16+:16]) + 1'b1;
  end

  // Follow one run of forward steps
  logic [3:0] last_state = ST_IDLE;
  logic [3:0] entry = ST_IDLE;
  logic [W_RUN-1:0] run = '0;
  logic [W_RUN-1:0] left = '0;
  logic [W_RUN-1:0] budget = '0;
  wire timed = seq_state != ST_IDLE && seq_state != ST_LOCKED;
  wire last_timed = last_state != ST_IDLE && last_state != ST_LOCKED;
  wire advanced = last_state != ST_IDLE && seq_state == last_state + 1'b1 && seq_step_cycles == 16'd0;
  wire restarted = timed && seq_step_cycles == 16'd0 && !advanced;

  wire [3:0] entry_now = restarted ? seq_state : entry;
  wire [W_RUN-1:0] run_now = restarted ? '0 : run;
  wire [W_RUN-1:0] budget_now = restarted ? rest[seq_state] : budget;
  wire [W_RUN-1:0] left_now = restarted ? rest[seq_state] - 1'b1 : left;
  wire [15:0] timeout_now = reg_step_cfg[(seq_state-1)*32+16+:16];
  wire [W_RUN-1:0] step_left = W_RUN'(timeout_now - seq_step_cycles);

  always @(posedge clk) begin
    last_state <= seq_state;
    entry <= entry_now;
    run <= run_now + 1'b1;
    left <= left_now - 1'b1;
    budget <= budget_now;
  end

  // Note whether the step settings have held since the run started
  logic [255:0] step_cfg_q = '0;
  logic steady = 1'b0;
  wire steady_now = restarted || (steady && reg_step_cfg == step_cfg_q);
  always @(posedge clk) begin
    step_cfg_q <= reg_step_cfg;
    steady <= steady_now;
  end

  // Track the largest TIMEOUT in force in each step and sum it over the finished steps
  logic [15:0] peak = '0;
  logic [W_RUN-1:0] spent = '0;
  wire first_cycle = timed && seq_step_cycles == 16'd0;
  wire [15:0] peak_before = first_cycle ? 16'd0 : peak;
  wire [15:0] peak_now = timeout_now > peak_before ? timeout_now : peak_before;
  wire [W_RUN-1:0] spent_now = restarted ? '0 : (advanced ? spent + W_RUN'(peak) + 1'b1 : spent);
  wire [W_RUN-1:0] steps_done = W_RUN'(seq_state - entry_now);
  always @(posedge clk) begin
    peak  <= peak_now;
    spent <= spent_now;
  end

  // Note the reasons the specification gives for entering a step other than the next one
  logic reason = 1'b0;
  logic stop_q = 1'b0;
  logic own_loss_q = 1'b0;
  always @(posedge clk) begin
    reason <= (seq_state == ST_IDLE && reg_cmd_start) || (seq_state != ST_IDLE && !ing_valid) ||
        (seq_state >= 4'd2 && tim_range_err) || (seq_state >= 4'd7 && frm_lost) ||
        (seq_state >= 4'd8 && frm_align_step) || (timed && seq_step_cycles >= timeout_now);
    stop_q <= reg_cmd_stop;
    own_loss_q <= (seq_state == ST_CD && !ing_valid) || (seq_state == ST_TIM && ing_valid && tim_range_err);
  end

  // Cycles left cover the rest of this step and every later step
  integer now;
  always @(posedge clk) begin
    if (rst_n && !init) begin
      assert (seq_state <= ST_LOCKED);

      for (now = 1; now <= STEPS; now = now + 1)
        if (seq_state == now && steady_now) assert (left_now >= rest[now+1] + step_left);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init && timed) begin
      // Steps of one run only move forward
      assert (entry_now >= 4'd1 && entry_now <= seq_state);

      // A run restarts only for a stated reason
      if (restarted) assert (reason);

      // A step never outlasts the largest TIMEOUT it has seen
      assert (seq_step_cycles <= peak_before);

      // Finished steps took at most their largest TIMEOUT + 1 cycles, and 65,536 at most
      assert (run_now <= spent_now + W_RUN'(seq_step_cycles));
      assert (spent_now <= steps_done << 16);

      // With the settings unchanged, cycles used and cycles left add up to the bound of the run
      if (steady_now) begin
        assert (seq_step_cycles <= timeout_now);
        assert (budget_now == rest[entry_now]);
        assert (run_now + left_now + 1'b1 == budget_now);
        assert (left_now < budget_now);
        assert (run_now < rest[entry_now]);
      end
    end
  end

  // Every run ends within its bound, in LOCKED, in idle on STOP or in a restart that is counted
  always @(posedge clk) begin
    if (rst_n && !init && last_timed && (restarted || !timed)) begin
      assert (run <= spent + W_RUN'(peak) + 1'b1);
      assert (run <= (W_RUN'(last_state - entry) + 1'b1) << 16);
      if (seq_state == ST_IDLE) assert (stop_q);
      if (restarted)
        assert (seq_evt_timeout || seq_evt_lock_lost || seq_evt_align || (own_loss_q && seq_state == last_state));
    end
  end

  // A return from LOCKED is counted too
  always @(posedge clk) begin
    if (rst_n && !init && last_state == ST_LOCKED && restarted)
      assert (seq_evt_lock_lost || seq_evt_align);
  end

endmodule
