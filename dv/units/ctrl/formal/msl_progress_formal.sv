// Formal harness for the acquisition bound

module msl_progress_formal (
`include "msl_seq_ports.svh"
);

`include "msl_seq_dut.svh"

  localparam integer STEPS = 8;
  localparam integer W_RUN = 8;
  localparam [15:0] TIMEOUT_MAX = 16'd7;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOCKED = 4'd9;

  // Hold the step settings for the whole run
  logic [255:0] step_cfg_q;
  always @(posedge clk) step_cfg_q <= reg_step_cfg;
  always @(*) if (!init) assume (reg_step_cfg == step_cfg_q);

  // Keep every timeout small, so the sums stay short
  genvar limit;
  for (limit = 0; limit < STEPS; limit = limit + 1) begin : g_limit
    always @(*) assume (reg_step_cfg[limit*32+16+:16] <= TIMEOUT_MAX);
  end

  // Cycles up to the end of each step, sums of TIMEOUT + 1
  logic [W_RUN-1:0] reach[0:STEPS];
  integer step;
  always @(*) begin
    reach[0] = '0;
    for (step = 1; step <= STEPS; step = step + 1)
      reach[step] = reach[step-1] + reg_step_cfg[(step-1)*32+16+:W_RUN] + 1'b1;
  end

  // Count the cycles of one run of forward steps
  logic [3:0] last_state = ST_IDLE;
  logic [3:0] entry = ST_IDLE;
  logic [W_RUN-1:0] run = '0;
  wire timed = seq_state != ST_IDLE && seq_state != ST_LOCKED;
  wire advanced = last_state != ST_IDLE && seq_state == last_state + 1'b1 && seq_step_cycles == 16'd0;
  wire restarted = timed && seq_step_cycles == 16'd0 && !advanced;

  // Reasons the specification gives for entering a step other than the next one
  wire [15:0] timeout_now = reg_step_cfg[(seq_state-1)*32+16+:16];
  logic reason = 1'b0;
  always @(posedge clk) begin
    reason <= (seq_state == ST_IDLE && reg_cmd_start) || (seq_state != ST_IDLE && !ing_valid) ||
        (seq_state >= 4'd2 && tim_range_err) || (seq_state >= 4'd7 && frm_lost) ||
        (seq_state >= 4'd8 && frm_align_step) || (timed && seq_step_cycles >= timeout_now);
  end

  always @(posedge clk) begin
    last_state <= seq_state;
    if (restarted) begin
      entry <= seq_state;
      run <= {{(W_RUN - 1) {1'b0}}, 1'b1};
    end else begin
      run <= run + 1'b1;
    end
  end

  wire [W_RUN-1:0] run_now = restarted ? '0 : run;
  wire [3:0] entry_now = restarted ? seq_state : entry;
  wire [W_RUN-1:0] done_before = reach[seq_state-1] - reach[entry_now-1];
  wire [W_RUN-1:0] whole_run = reach[STEPS] - reach[entry_now-1];
  wire [W_RUN-1:0] cold_bound = reach[STEPS];

  always @(posedge clk) begin
    if (rst_n && !init && timed) begin
      // Steps of one run only move forward
      assert (entry_now >= 4'd1 && entry_now <= seq_state);

      // A run restarts only for a stated reason
      if (restarted) assert (reason);

      // A step never outlasts its timeout
      assert (seq_step_cycles <= timeout_now);

      // Cycles spent so far fit the spans of the steps passed
      assert (run_now <= done_before + seq_step_cycles);

      // The run reaches LOCKED or is restarted within its bound
      assert (run_now < whole_run);
      if (entry_now == 4'd1) assert (run_now < cold_bound);
    end
  end

endmodule
