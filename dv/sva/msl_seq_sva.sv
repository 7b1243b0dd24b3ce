// Sequencer and commit checker

module msl_seq_sva #(
    parameter int W_STEP = 4,
    parameter int W_CNT  = 16,
    parameter int W_TAG  = 14
) (
    input logic clk,
    input logic rst_n,
    input logic timed_step,
    input logic [W_STEP-1:0] state_q,
    input logic [W_CNT-1:0] step_cnt_q,
    input logic [W_CNT-1:0] timeout,
    input logic pend_q,
    input logic staged_q,
    input logic travel_q,
    input logic stage,
    input logic dp_hit,
    input logic apply_ok,
    input logic commit_q,
    input logic pre_q,
    input logic [W_TAG-1:0] seq_tag
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  // Every timed step ends within its timeout plus one cycle
  a_step_progress :
  assert property (@(posedge clk) disable iff (checks_off)
      timed_step && step_cnt_q >= timeout |=> step_cnt_q == '0);

  // The step counter only counts up or restarts
  a_step_count :
  assert property (@(posedge clk) disable iff (checks_off)
      ##1 step_cnt_q == '0 || step_cnt_q == $past(step_cnt_q) + 1'b1 || &step_cnt_q);

  // One commit at a time
  a_commit_exclusive :
  assert property (@(posedge clk) disable iff (checks_off)
      $onehot0({pend_q, staged_q, travel_q}));

  // Staging only from a pending commit or apply-now
  a_stage_source :
  assert property (@(posedge clk) disable iff (checks_off)
      stage |-> (dp_hit && pend_q) || (apply_ok && !pend_q && !staged_q && !travel_q));

  // The commit tag follows the pre-commit tag
  a_pre_then_commit :
  assert property (@(posedge clk) disable iff (checks_off)
      pre_q |=> commit_q);
  a_commit_after_pre :
  assert property (@(posedge clk) disable iff (checks_off)
      ##1 commit_q |-> $past(pre_q));

  // Outputs are known
  a_tag_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(seq_tag));

endmodule

bind msl_seq msl_seq_sva #(
    .W_STEP(W_STEP),
    .W_CNT (W_CNT),
    .W_TAG (W_TAG)
) u_msl_seq_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .timed_step(timed_step),
    .state_q   (state_q),
    .step_cnt_q(step_cnt_q),
    .timeout   (timeout),
    .pend_q    (pend_q),
    .staged_q  (staged_q),
    .travel_q  (travel_q),
    .stage     (stage),
    .dp_hit    (dp_hit),
    .apply_ok  (apply_ok),
    .commit_q  (commit_q),
    .pre_q     (pre_q),
    .seq_tag   (seq_tag)
);
