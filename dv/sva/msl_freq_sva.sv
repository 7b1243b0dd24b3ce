// Frequency unit checker

module msl_freq_sva (
    input logic clk,
    input logic rst_n,
    input logic [13:0] eq_tag,
    input logic [13:0] frq_tag,
    input logic [1:0] frq_mode,
    input logic [23:0] frq_word,
    input logic [23:0] frq_word_applied,
    input logic [23:0] frq_theta,
    input logic [23:0] frq_integral,
    input logic [3:0] frq_pull_count,
    input logic [1:0] frq_format,
    input logic [16:0] frq_loop_error,
    input logic [19:0] frq_drift,
    input logic frq_step_valid,
    input logic frq_result_taken,
    input logic [4:0] frq_kc_change,
    input logic frq_dump_valid,
    input logic frq_dump_strong,
    input logic frq_cordic_valid
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // Tags leave unchanged after L_FRQ cycles
  a_tag_latency :
  assert property (@(posedge clk) disable iff (checks_off) since_reset > L_FRQ |-> frq_tag == $past(
      eq_tag, L_FRQ
  ));

  // The NCO phase advances by P symbols of the applied word every cycle
  a_phase_continuous :
  assert property (@(posedge clk) disable iff (checks_off) since_reset > 1 |-> frq_theta == 24'($past(
      frq_theta
  ) + ($past(
      frq_word_applied
  ) << $clog2(
      P
  ))));

  // The word stays inside +-0.125 turn per symbol
  a_word_range :
  assert property (@(posedge clk) disable iff (checks_off) ($signed(
      frq_word
  ) >= -24'sd2097152) && ($signed(
      frq_word
  ) <= 24'sd2097151));

  // HOLD freezes the word
  a_hold_freezes :
  assert property (@(posedge clk) disable iff (checks_off)
      (frq_mode != FRQ_MODE_COARSE && frq_mode != FRQ_MODE_TRACK) |=> $stable(
      frq_word
  ));

  // TRACK follows the integral word one cycle later
  a_track_follows :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_mode == FRQ_MODE_TRACK |=> frq_word == $past(
      frq_integral
  ));

  // The pull-in count stops at 8 and restarts outside TRACK
  a_pull_bound :
  assert property (@(posedge clk) disable iff (checks_off) frq_pull_count <= 4'd8);

  a_pull_restart :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_mode != FRQ_MODE_TRACK |=> frq_pull_count == 4'd0);

  // Hold residuals stay inside the bound of their format
  function automatic int residual_bound(input logic [1:0] format);
    return 32768 >> format;
  endfunction

  int bound;
  assign bound = residual_bound(frq_format);
  wire signed [16:0] loop_error = frq_loop_error;
  wire hold_inside = loop_error >= -bound && loop_error < bound;

  a_hold_clip :
  assert property (@(posedge clk) disable iff (checks_off) frq_pull_count == 4'd8 |-> hold_inside);

  // The drift word moves only with a TRACK step, a coarse result or a new window length
  a_drift_on_step :
  assert property (@(posedge clk) disable iff (checks_off)
      !(frq_step_valid && frq_mode == FRQ_MODE_TRACK) &&
      !(frq_result_taken && frq_mode == FRQ_MODE_COARSE) && frq_kc_change == 5'd0 |=> $stable(
      frq_drift
  ));

  // A weak sum never enters the CORDIC pipeline as a result
  a_weak_dropped :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_dump_valid && !frq_dump_strong |=> !frq_cordic_valid);

  a_coarse_clears_drift :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_result_taken && frq_mode == FRQ_MODE_COARSE |=> frq_drift == 20'd0);

endmodule

bind msl_freq msl_freq_sva u_msl_freq_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .eq_tag          (eq_tag),
    .frq_tag         (frq_tag),
    .frq_mode        (frq_mode),
    .frq_word        (frq_word),
    .frq_word_applied(frq_word_applied),
    .frq_theta       (frq_theta),
    .frq_integral    (frq_integral),
    .frq_pull_count  (frq_pull_count),
    .frq_format      (frq_format),
    .frq_loop_error  (frq_loop_error),
    .frq_drift       (frq_drift),
    .frq_step_valid  (frq_step_valid),
    .frq_result_taken(frq_result_taken),
    .frq_kc_change   (frq_kc_change),
    .frq_dump_valid  (frq_result_valid[0]),
    .frq_dump_strong (frq_dump_strong),
    .frq_cordic_valid(frq_result_valid[1])
);
