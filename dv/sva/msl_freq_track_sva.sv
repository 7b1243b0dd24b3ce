// Frequency loop checker

module msl_freq_track_sva (
    input logic clk,
    input logic rst_n,
    input logic [1:0] frq_mode,
    input logic frq_coarse_entry,
    input logic [23:0] frq_word,
    input logic [23:0] frq_integral,
    input logic [3:0] frq_pull_count,
    input logic [1:0] frq_format,
    input logic [16:0] frq_loop_error,
    input logic [19:0] frq_drift,
    input logic frq_step_valid,
    input logic frq_result_taken,
    input logic frq_result_tainted,
    input logic [4:0] frq_shift,
    input logic [4:0] frq_kc_change,
    input logic [4:0] frq_ki,
    input logic [4:0] frq_drift_shift
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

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

  // The drift gain is that of the active KI, from reset on
  wire [4:0] drift_shift_expected = frq_ki >= 5'd15 ? 5'd31 : {frq_ki[3:0], 1'b0} + 5'd2;

  a_drift_gain :
  assert property (@(posedge clk) disable iff (checks_off) frq_drift_shift == drift_shift_expected);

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

  // The drift word moves only with a TRACK step, a coarse result or entry, or a new window length
  a_drift_on_step :
  assert property (@(posedge clk) disable iff (checks_off)
      !(frq_step_valid && frq_mode == FRQ_MODE_TRACK) &&
      !(frq_result_taken && frq_mode == FRQ_MODE_COARSE) && !frq_coarse_entry &&
      frq_kc_change == 5'd0 |=> $stable(
      frq_drift
  ));

  // A tainted pull-in window is clipped to the QPSK bound, a hold window to the bound of its format
  localparam int PULL_BOUND = 32768;
  wire pulling = frq_pull_count < 4'd8;
  wire pull_inside = loop_error >= -PULL_BOUND && loop_error < PULL_BOUND;
  wire signed [23:0] integral_now = frq_integral;
  wire signed [19:0] drift_now = frq_drift;
  wire signed [24:0] drift_term = drift_now >>> 8;
  wire [24:0] drift_move = drift_term < 0 ? -drift_term : drift_term;
  int step_bound;
  assign step_bound = pulling ? PULL_BOUND : bound;
  wire [24:0] step_limit = (step_bound >> frq_shift) == 0 ? 25'd1 : 25'(step_bound >> frq_shift);
  logic result_tainted_before;
  logic result_pulling_before;
  logic [24:0] step_limit_before;
  always_ff @(posedge clk) begin
    result_tainted_before <= frq_result_tainted;
    result_pulling_before <= pulling;
    step_limit_before <= step_limit;
  end
  wire track_step = frq_step_valid && frq_mode == FRQ_MODE_TRACK;
  wire bounded_step = track_step && (result_tainted_before || !result_pulling_before);

  function automatic logic [24:0] distance(input logic signed [23:0] a,
                                           input logic signed [23:0] b);
    logic signed [24:0] d;
    d = 25'(a) - 25'(b);
    return d < 0 ? -d : d;
  endfunction

  a_taint_clip :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_result_taken && frq_result_tainted && pulling |-> pull_inside);

  // Tainted pull-in steps and every hold step move the integral word by a bounded amount
  a_step_bound :
  assert property (@(posedge clk) disable iff (checks_off) bounded_step |=> distance(
      integral_now, $past(integral_now)
  ) <= $past(
      step_limit_before
  ) + $past(
      drift_move
  ));

  a_coarse_clears_drift :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_result_taken && frq_mode == FRQ_MODE_COARSE |=> frq_drift == 20'd0);

  // Entry into COARSE clears the word, the integral word and the drift word
  a_coarse_entry_clears :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_coarse_entry |=> frq_word == 24'd0 && frq_integral == 24'd0 && frq_drift == 20'd0);

  // No result is taken in the entry cycle
  a_coarse_entry_no_result :
  assert property (@(posedge clk) disable iff (checks_off) frq_coarse_entry |-> !frq_result_taken);

endmodule

bind msl_freq_track msl_freq_track_sva u_msl_freq_track_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .frq_mode          (mode),
    .frq_coarse_entry  (coarse_entry),
    .frq_word          (word),
    .frq_integral      (integral),
    .frq_pull_count    (pull_count),
    .frq_format        (format),
    .frq_loop_error    (loop_error),
    .frq_drift         (drift),
    .frq_step_valid    (step_valid),
    .frq_result_taken  (result_taken),
    .frq_result_tainted(result_tainted),
    .frq_shift         (shift),
    .frq_kc_change     (kc_change),
    .frq_ki            (ki),
    .frq_drift_shift   (drift_shift)
);
