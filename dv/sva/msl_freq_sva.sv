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
    input logic frq_cordic_valid,
    input logic frq_coarse_entry,
    input logic [5:0] frq_blank,
    input logic frq_result_taken,
    input logic [1:0] frq_mode,
    input logic [1:0] frq_stage,
    input logic [1:0] frq_result_stage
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

  // Entry into COARSE blanks 16 cycles of blocks derotated with the old word
  a_entry_blank :
  assert property (@(posedge clk) disable iff (checks_off) frq_coarse_entry |=> frq_blank == 6'd16);

  // A COARSE result is taken only in the stage its sum was formed in
  a_coarse_stage :
  assert property (@(posedge clk) disable iff (checks_off)
      frq_result_taken && frq_mode == FRQ_MODE_COARSE |-> frq_result_stage == frq_stage);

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
    .frq_cordic_valid(frq_result_valid[1]),
    .frq_coarse_entry(frq_coarse_entry),
    .frq_blank       (frq_blank),
    .frq_result_taken(frq_result_taken),
    .frq_mode        (frq_mode),
    .frq_stage       (frq_stage),
    .frq_result_stage(frq_result_stage_out)
);
