// Sequencer and commit cover points

module msl_seq_cov #(
    parameter int W_STEP = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [W_STEP-1:0] state_q,
    input logic restart,
    input logic timed_out,
    input logic align_step,
    input logic reg_cmd_start,
    input logic reg_cmd_stop,
    input logic reg_cmd_cancel,
    input logic reg_cmd_arm,
    input logic dp_hit,
    input logic first_lock_q,
    input logic pend_q,
    input logic staged_q,
    input logic travel_q,
    input logic auto_cancel,
    input logic [2:0] refuse_code
);

  // Sample only after a reset, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire sample_on = rst_n && seen_reset;

  localparam logic [2:0] REFUSE_LOSS = 3'd5;

  // Name the meeting requests
  wire start_with_stop = reg_cmd_start && reg_cmd_stop;
  wire cancel_at_decision = reg_cmd_cancel && dp_hit;
  wire arm_at_loss = reg_cmd_arm && refuse_code == REFUSE_LOSS;
  wire pending_auto_cancel = pend_q && auto_cancel && !dp_hit;
  wire arm_while_staged = reg_cmd_arm && first_lock_q && staged_q;
  wire arm_while_travel = reg_cmd_arm && first_lock_q && travel_q && !staged_q;

  // Restarts of a step in place
  wire restart_cd = restart && state_q == 4'd1;
  wire restart_tim = restart && state_q == 4'd2;
  wire restart_cma = restart && timed_out && state_q == 4'd3;
  wire restart_track = restart && align_step && state_q == 4'd8;

  // Transition bins take literal states, because Verilator 5.052 stops on a
  // parameter inside a transition bin.
  covergroup cg_seq_state;
    cp_state : coverpoint state_q {
      bins idle = {4'd0};
      bins cd = {4'd1};
      bins tim = {4'd2};
      bins cma = {4'd3};
      bins rde = {4'd4};
      bins frq = {4'd5};
      bins frame = {4'd6};
      bins align = {4'd7};
      bins track = {4'd8};
      bins locked = {4'd9};
    }
    cp_transition : coverpoint state_q {
      bins cd_to_idle = (4'd1 => 4'd0);
      bins tim_to_idle = (4'd2 => 4'd0);
      bins cma_to_idle = (4'd3 => 4'd0);
      bins rde_to_idle = (4'd4 => 4'd0);
      bins frq_to_idle = (4'd5 => 4'd0);
      bins frame_to_idle = (4'd6 => 4'd0);
      bins align_to_idle = (4'd7 => 4'd0);
      bins track_to_idle = (4'd8 => 4'd0);
      bins locked_to_idle = (4'd9 => 4'd0);
      bins idle_to_cd = (4'd0 => 4'd1);
      bins cd_to_tim = (4'd1 => 4'd2);
      bins tim_to_cma = (4'd2 => 4'd3);
      bins cma_to_rde = (4'd3 => 4'd4);
      bins rde_to_frq = (4'd4 => 4'd5);
      bins frq_to_frame = (4'd5 => 4'd6);
      bins frame_to_align = (4'd6 => 4'd7);
      bins align_to_track = (4'd7 => 4'd8);
      bins track_to_locked = (4'd8 => 4'd9);
      bins tim_to_cd = (4'd2 => 4'd1);
      bins cma_to_cd = (4'd3 => 4'd1);
      bins rde_to_cd = (4'd4 => 4'd1);
      bins frq_to_cd = (4'd5 => 4'd1);
      bins frame_to_cd = (4'd6 => 4'd1);
      bins align_to_cd = (4'd7 => 4'd1);
      bins track_to_cd = (4'd8 => 4'd1);
      bins locked_to_cd = (4'd9 => 4'd1);
      bins cma_to_tim = (4'd3 => 4'd2);
      bins rde_to_tim = (4'd4 => 4'd2);
      bins frq_to_tim = (4'd5 => 4'd2);
      bins frame_to_tim = (4'd6 => 4'd2);
      bins align_to_tim = (4'd7 => 4'd2);
      bins track_to_tim = (4'd8 => 4'd2);
      bins locked_to_tim = (4'd9 => 4'd2);
      bins rde_to_cma = (4'd4 => 4'd3);
      bins frq_to_cma = (4'd5 => 4'd3);
      bins frame_to_cma = (4'd6 => 4'd3);
      bins align_to_frame = (4'd7 => 4'd6);
      bins track_to_frame = (4'd8 => 4'd6);
      bins locked_to_frame = (4'd9 => 4'd6);
      bins locked_to_track = (4'd9 => 4'd8);
    }
    cp_restart_cd : coverpoint restart_cd {bins hit = {1'b1};}
    cp_restart_tim : coverpoint restart_tim {bins hit = {1'b1};}
    cp_restart_cma : coverpoint restart_cma {bins hit = {1'b1};}
    cp_restart_track : coverpoint restart_track {bins hit = {1'b1};}
  endgroup

  covergroup cg_seq_meet;
    cp_start_with_stop : coverpoint start_with_stop {bins hit = {1'b1};}
    cp_cancel_at_decision : coverpoint cancel_at_decision {bins hit = {1'b1};}
    cp_arm_at_loss : coverpoint arm_at_loss {bins hit = {1'b1};}
    cp_pending_auto_cancel : coverpoint pending_auto_cancel {bins hit = {1'b1};}
    cp_arm_while_staged : coverpoint arm_while_staged {bins hit = {1'b1};}
    cp_arm_while_travel : coverpoint arm_while_travel {bins hit = {1'b1};}
  endgroup

  cg_seq_state state_cov = new;
  cg_seq_meet meet_cov = new;

  always @(posedge clk) begin
    if (sample_on) begin
      state_cov.sample();
      meet_cov.sample();
    end
  end

endmodule

bind msl_seq msl_seq_cov #(
    .W_STEP(W_STEP)
) u_msl_seq_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .state_q      (state_q),
    .restart      (restart),
    .timed_out    (timed_out),
    .align_step   (align_step),
    .reg_cmd_start(reg_cmd_start),
    .reg_cmd_stop (reg_cmd_stop),
    .reg_cmd_cancel(reg_cmd_cancel),
    .reg_cmd_arm  (reg_cmd_arm),
    .dp_hit       (dp_hit),
    .first_lock_q (first_lock_q),
    .pend_q       (pend_q),
    .staged_q     (staged_q),
    .travel_q     (travel_q),
    .auto_cancel  (auto_cancel),
    .refuse_code  (refuse_code)
);
