// Frequency unit checker

module msl_freq_sva (
    input logic clk,
    input logic rst_n,
    input logic [13:0] eq_tag,
    input logic [13:0] frq_tag,
    input logic [23:0] frq_word_applied,
    input logic [23:0] frq_theta,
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

  // A weak sum never enters the CORDIC pipeline as a result
  a_weak_dropped :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_dump_valid && !frq_dump_strong |=> !frq_cordic_valid);

endmodule

bind msl_freq msl_freq_sva u_msl_freq_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .eq_tag          (eq_tag),
    .frq_tag         (frq_tag),
    .frq_word_applied(frq_word_applied),
    .frq_theta       (frq_theta),
    .frq_dump_valid  (frq_result_valid[0]),
    .frq_dump_strong (frq_dump_strong),
    .frq_cordic_valid(frq_result_valid[1])
);
