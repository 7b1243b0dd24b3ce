// Commit timing and acquisition bound checker

module msl_seq_commit_sva (
    clk,
    rst_n,
    reg_cmd_cancel,
    reg_cmd_stop,
    reg_cmd_arm_sf,
    reg_step_cfg,
    reg_cmd_start,
    ing_valid,
    tim_range_err,
    frm_lost,
    frm_align_step,
    frm_offset,
    frm_sf_bidx,
    seq_tag,
    state_q,
    state_next,
    step_cnt_q,
    sf_q,
    bidx_q,
    pend_q,
    pend_sf_prev_q,
    arm_sf_q,
    staged_q,
    travel_q,
    commit_q,
    arm_ok,
    apply_ok,
    stage,
    rephase,
    loss_counted,
    timed_out,
    evt_commit_done_q,
    evt_lock_lost_q,
    evt_timeout_q,
    evt_align_q
);

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  localparam int STEPS = 8;
  localparam int W_BI = $clog2(BLOCKS_PER_SF);
  localparam int DP_BIDX = BLOCKS_PER_SF / 2;
  localparam int L_PIPE = L_ING + L_TIM + L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM + L_DMP;
  localparam int W_POS = W_SF + W_BI;
  localparam int W_RUN = 20;
  localparam int K_FRM = L_CDC + L_EQ + L_FRQ + L_CPR + L_FRM;

  input logic clk;
  input logic rst_n;
  input logic reg_cmd_cancel;
  input logic reg_cmd_stop;
  input logic [W_SF-1:0] reg_cmd_arm_sf;
  input logic [STEPS*32-1:0] reg_step_cfg;
  input logic reg_cmd_start;
  input logic ing_valid;
  input logic tim_range_err;
  input logic frm_lost;
  input logic frm_align_step;
  input logic [W_LANE-1:0] frm_offset;
  input logic [W_BIDX-1:0] frm_sf_bidx;
  input logic [W_TAG-1:0] seq_tag;
  input logic [3:0] state_q;
  input logic [3:0] state_next;
  input logic [15:0] step_cnt_q;
  input logic [W_SF-1:0] sf_q;
  input logic [W_BI-1:0] bidx_q;
  input logic pend_q;
  input logic [W_SF-1:0] pend_sf_prev_q;
  input logic [W_SF-1:0] arm_sf_q;
  input logic staged_q;
  input logic travel_q;
  input logic commit_q;
  input logic arm_ok;
  input logic apply_ok;
  input logic stage;
  input logic rephase;
  input logic loss_counted;
  input logic timed_out;
  input logic evt_commit_done_q;
  input logic evt_lock_lost_q;
  input logic evt_timeout_q;
  input logic evt_align_q;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  // Count the first cycles after reset
  int since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < L_TIM) since_reset <= since_reset + 1;
  end

  // Timer position and the decision point of the armed commit
  logic [W_SF-1:0] target;
  wire [W_POS-1:0] position = {sf_q, bidx_q};
  wire [W_POS-1:0] decision = {target - 1'b1, DP_BIDX[W_BI-1:0]};
  wire [W_POS-1:0] to_decision = decision - position;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) target <= '0;
    else if (arm_ok) target <= reg_cmd_arm_sf;
  end

  // Follow a staged commit to the end of its travel
  logic active;
  logic from_dp;
  logic moved;
  int age;
  logic [W_SF-1:0] commit_sf;
  int to_commit;
  int to_done;
  always_comb begin
    to_commit = from_dp ? BLOCKS_PER_SF - DP_BIDX : 2;
    to_done = to_commit + L_PIPE + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      from_dp <= 1'b0;
      moved <= 1'b0;
      age <= 0;
      commit_sf <= '0;
    end else if (stage) begin
      active <= 1'b1;
      from_dp <= pend_q;
      moved <= rephase;
      commit_sf <= target;
      age <= 1;
    end else if (active) begin
      if (age == to_done) active <= 1'b0;
      moved <= moved || rephase;
      age <= age + 1;
    end
  end

  // Reasons that end a pending commit
  wire cancel_reason = stage || reg_cmd_cancel || reg_cmd_stop || loss_counted || timed_out || rephase;

  // An accepted arm leaves its decision point ahead
  wire [W_SF-1:0] arm_ahead = reg_cmd_arm_sf - sf_q;
  a_arm_range :
  assert property (@(posedge clk) disable iff (checks_off)
      arm_ok |-> arm_ahead != '0 && !arm_ahead[W_SF-1] && !(arm_ahead == 1 && bidx_q >= DP_BIDX));
  a_pending_target :
  assert property (@(posedge clk) disable iff (checks_off)
      pend_q |-> arm_sf_q == target && pend_sf_prev_q == target - 1'b1 && !to_decision[W_POS-1]);

  // Staging happens at the decision point or by apply-now, never during a commit
  a_stage_at_decision :
  assert property (@(posedge clk) disable iff (checks_off)
      stage && pend_q |-> position == decision);
  a_stage_apply_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      stage && !pend_q |-> apply_ok && !staged_q && !travel_q);
  a_stage_once :
  assert property (@(posedge clk) disable iff (checks_off)
      stage |-> !active || age == to_done);

  // Only an accepted arm starts a commit, and a refused one changes nothing
  a_arm_only :
  assert property (@(posedge clk) disable iff (checks_off)
      !arm_ok |=> $stable(arm_sf_q) && !$rose(pend_q));

  // A pending commit ends only by staging or a cancel reason
  a_pending_end :
  assert property (@(posedge clk) disable iff (checks_off)
      pend_q && !cancel_reason |=> pend_q);
  a_cancel_effective :
  assert property (@(posedge clk) disable iff (checks_off)
      pend_q && !stage && cancel_reason |=> !pend_q && !staged_q);

  // The commit block and the end of travel come at fixed cycles after staging
  a_commit_cycle :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_q == (active && age == to_commit));
  a_commit_first_block :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_q && from_dp && !moved |-> bidx_q == '0 && sf_q == commit_sf);
  a_travel :
  assert property (@(posedge clk) disable iff (checks_off)
      active && age > to_commit && age < to_done |-> travel_q);
  a_done_cycle :
  assert property (@(posedge clk) disable iff (checks_off)
      evt_commit_done_q == (active && age == to_done));

  c_commit_on_target :
  cover property (@(posedge clk) disable iff (checks_off) commit_q && from_dp && !moved);

  // Block tags advance one block per cycle, moved only by a re-phase
  wire [W_BI-1:0] found_bidx = frm_sf_bidx[W_BI-1:0] + W_BI'(K_FRM + 2) - W_BI'(frm_offset != '0);
  wire found = state_q == 4'd6 && state_next == 4'd7;
  wire moves = found && (frm_offset != '0 || found_bidx != bidx_q + 1'b1);
  wire [W_POS-1:0] next_position = moves ? {sf_q + 1'b1, found_bidx} : position + 1'b1;

  a_tag_order :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> position == $past(next_position));
  a_tag_sfs :
  assert property (@(posedge clk) disable iff (checks_off) seq_tag[TAG_SFS] == (bidx_q == '0));
  a_tag_epoch :
  assert property (@(posedge clk) disable iff (checks_off)
      1'b1 |=> seq_tag[TAG_EPOCH] == ($past(seq_tag[TAG_EPOCH]) ^ seq_tag[TAG_COMMIT]));
  a_tag_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      since_reset >= L_TIM - 1 |-> seq_tag[TAG_VALID] == $past(ing_valid, L_TIM - 1));

  // Count one run of forward steps, restarted by any return, start or settings change
  logic [3:0] last_state;
  logic [3:0] entry;
  logic [W_RUN-1:0] run;
  logic [STEPS*32-1:0] run_cfg;
  logic [W_RUN-1:0] reach[0:STEPS];
  wire timed = state_q != 4'd0 && state_q != 4'd9;
  wire advanced = last_state != 4'd0 && state_q == last_state + 1'b1 && step_cnt_q == '0;
  wire restarted = timed && step_cnt_q == '0 && !advanced;
  wire [3:0] entry_now = restarted ? state_q : entry;
  wire [W_RUN-1:0] run_now = restarted ? '0 : run;
  wire same_cfg = restarted || reg_step_cfg == run_cfg;

  always_comb begin
    reach[0] = '0;
    for (int step = 1; step <= STEPS; step++)
      reach[step] = reach[step-1] + W_RUN'(reg_step_cfg[(step-1)*32+16+:16]) + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_state <= '0;
      entry <= '0;
      run <= '0;
      run_cfg <= '0;
    end else begin
      last_state <= state_q;
      if (restarted) begin
        entry <= state_q;
        run <= 1;
        run_cfg <= reg_step_cfg;
      end else begin
        run <= run + 1'b1;
      end
    end
  end

  // A run restarts only for a reason the specification gives
  wire [15:0] timeout_now = reg_step_cfg[(state_q-1)*32+16+:16];
  wire reason = (state_q == 4'd0 && reg_cmd_start) || (state_q != 4'd0 && !ing_valid) ||
      (state_q >= 4'd2 && tim_range_err) || (state_q >= 4'd7 && frm_lost) ||
      (state_q >= 4'd8 && frm_align_step) || (timed && step_cnt_q >= timeout_now);

  a_run_reason :
  assert property (@(posedge clk) disable iff (checks_off) ##1 restarted |-> $past(reason));

  // A run reaches LOCKED or restarts within the sum of TIMEOUT + 1 of its steps
  a_run_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      timed && same_cfg |-> run_now < reach[STEPS] - reach[entry_now-1]);

  // Cycles left in the run, loaded at its start and counted down every cycle
  logic [W_RUN-1:0] left;
  logic steady;
  wire steady_now = restarted || (steady && reg_step_cfg == run_cfg);
  wire [W_RUN-1:0] budget_now = reach[STEPS] - reach[entry_now-1];
  wire [W_RUN-1:0] left_now = restarted ? reach[STEPS] - reach[state_q-1] - 1'b1 : left;
  wire [W_RUN-1:0] step_left = W_RUN'(timeout_now - step_cnt_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left <= '0;
      steady <= 1'b0;
    end else begin
      left <= left_now - 1'b1;
      steady <= steady_now;
    end
  end

  // Only the steps of the table are reached
  a_state_range :
  assert property (@(posedge clk) disable iff (checks_off) state_q <= 4'd9);

  // Steps of one run only move forward
  a_run_forward :
  assert property (@(posedge clk) disable iff (checks_off) timed |-> entry_now >= 4'd1 && entry_now <= state_q);

  // A step never outlasts its timeout while the settings hold
  a_step_timeout :
  assert property (@(posedge clk) disable iff (checks_off) timed && steady_now |-> step_cnt_q <= timeout_now);

  // Cycles left cover the rest of this step and every later step
  a_run_left :
  assert property (@(posedge clk) disable iff (checks_off)
      timed && steady_now |-> left_now >= reach[STEPS] - reach[state_q] + step_left);

  // Cycles used and cycles left add up to the bound of the run
  a_run_split :
  assert property (@(posedge clk) disable iff (checks_off)
      timed && steady_now |-> run_now + left_now + 1'b1 == budget_now && left_now < budget_now);

  // Largest TIMEOUT in force in each step, summed over the finished steps of the run
  logic [15:0] peak;
  logic [W_RUN-1:0] spent;
  logic own_loss;
  wire last_timed = last_state != 4'd0 && last_state != 4'd9;
  wire [15:0] peak_before = step_cnt_q == '0 ? '0 : peak;
  wire [15:0] peak_now = timeout_now > peak_before ? timeout_now : peak_before;
  wire [W_RUN-1:0] spent_now = restarted ? '0 : (advanced ? spent + W_RUN'(peak) + 1'b1 : spent);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak <= '0;
      spent <= '0;
      own_loss <= 1'b0;
    end else begin
      peak <= peak_now;
      spent <= spent_now;
      own_loss <= (state_q == 4'd1 && !ing_valid) || (state_q == 4'd2 && ing_valid && tim_range_err);
    end
  end

  // A step never outlasts the largest TIMEOUT it has seen, whatever software writes
  a_step_peak :
  assert property (@(posedge clk) disable iff (checks_off) timed |-> step_cnt_q <= peak_before);
  a_run_peak :
  assert property (@(posedge clk) disable iff (checks_off) timed |-> run_now <= spent_now + W_RUN'(step_cnt_q));

  // A run ends within the sum of the largest TIMEOUT + 1 of its steps, and within 65,536 cycles a step
  a_run_end :
  assert property (@(posedge clk) disable iff (checks_off)
      last_timed && (restarted || state_q == 4'd0 || state_q == 4'd9) |->
      run <= spent + W_RUN'(peak) + 1'b1 && run <= (W_RUN'(last_state - entry) + 1'b1) << 16);

  // A run that ends short of LOCKED is stopped by software or counted
  a_run_stopped :
  assert property (@(posedge clk) disable iff (checks_off)
      last_state != 4'd0 && state_q == 4'd0 |-> $past(reg_cmd_stop));
  a_restart_counted :
  assert property (@(posedge clk) disable iff (checks_off)
      last_state != 4'd0 && restarted |->
      evt_timeout_q || evt_lock_lost_q || evt_align_q || (own_loss && state_q == last_state));

  c_cold_lock :
  cover property (@(posedge clk) disable iff (checks_off)
      last_state == 4'd8 && state_q == 4'd9 && entry == 4'd1);

endmodule

bind msl_seq msl_seq_commit_sva u_msl_seq_commit_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .reg_cmd_cancel   (reg_cmd_cancel),
    .reg_cmd_stop     (reg_cmd_stop),
    .reg_cmd_arm_sf   (reg_cmd_arm_sf),
    .reg_step_cfg     (reg_step_cfg),
    .reg_cmd_start    (reg_cmd_start),
    .ing_valid        (ing_valid),
    .tim_range_err    (tim_range_err),
    .frm_lost         (frm_lost),
    .frm_align_step   (frm_align_step),
    .frm_offset       (frm_offset),
    .frm_sf_bidx      (frm_sf_bidx),
    .seq_tag          (seq_tag),
    .state_q          (state_q),
    .state_next       (state_next),
    .step_cnt_q       (step_cnt_q),
    .sf_q             (sf_q),
    .bidx_q           (bidx_q),
    .pend_q           (pend_q),
    .pend_sf_prev_q   (pend_sf_prev_q),
    .arm_sf_q         (arm_sf_q),
    .staged_q         (staged_q),
    .travel_q         (travel_q),
    .commit_q         (commit_q),
    .arm_ok           (arm_ok),
    .apply_ok         (apply_ok),
    .stage            (stage),
    .rephase          (rephase),
    .loss_counted     (loss_counted),
    .timed_out        (timed_out),
    .evt_commit_done_q(evt_commit_done_q),
    .evt_lock_lost_q  (evt_lock_lost_q),
    .evt_timeout_q    (evt_timeout_q),
    .evt_align_q      (evt_align_q)
);
