// Timing assertions

module msl_timing_sva #(
    parameter int S = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [13:0] seq_tag,
    input logic [13:0] tim_tag,
    input logic seq_tim_apply,
    input logic seq_tim_loop_en,
    input logic cdc_ted_valid,
    input logic [4:0] tim_kp,
    input logic [4:0] tim_ki,
    input logic [23:0] tim_freq_corr,
    input logic tim_range_err,
    input logic [31:0] tim_status
);

  localparam int D_MIN = -32;
  localparam int D_MAX = S + 31;

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  int since_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset  <= 1'b1;
      since_reset <= 0;
    end else if (since_reset < 1000) begin
      since_reset <= since_reset + 1;
    end
  end
  wire checks_off = !rst_n || !seen_reset;

  wire signed [9:0] status_delay = tim_status[25:16];

  // Tag is the sequencer tag of the previous cycle
  a_tag :
  assert property (@(posedge clk) disable iff (checks_off) since_reset >= 1 |-> tim_tag == $past(
      seq_tag
  ));

  // Integer delay stays inside the range
  a_delay_range :
  assert property (@(posedge clk) disable iff (checks_off)
    int'(status_delay) >= D_MIN && int'(status_delay) <= D_MAX);

  // A range error restarts the integer delay at zero
  a_range_restart :
  assert property (@(posedge clk) disable iff (checks_off) tim_range_err |=> status_delay == 10'sd0);

  // The integral path moves only on an enabled TED
  a_freq_hold :
  assert property (@(posedge clk) disable iff (checks_off) since_reset >= 4 && !$past(
      cdc_ted_valid && seq_tim_loop_en, 3
  ) |-> $stable(
      tim_freq_corr
  ));

  // Gains move only on apply
  a_gain_hold :
  assert property (@(posedge clk) disable iff (checks_off) !seq_tim_apply |=> $stable(
      {tim_kp, tim_ki}
  ));

  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {tim_tag, tim_freq_corr, tim_range_err, tim_status}
  ));

  c_range :
  cover property (@(posedge clk) disable iff (checks_off) tim_range_err);

endmodule

bind msl_timing msl_timing_sva #(
    .S(S)
) u_msl_timing_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_tag        (seq_tag),
    .tim_tag        (tim_tag),
    .seq_tim_apply  (seq_tim_apply),
    .seq_tim_loop_en(seq_tim_loop_en),
    .cdc_ted_valid  (cdc_ted_valid),
    .tim_kp         (tim_kp),
    .tim_ki         (tim_ki),
    .tim_freq_corr  (tim_freq_corr),
    .tim_range_err  (tim_range_err),
    .tim_status     (tim_status)
);
