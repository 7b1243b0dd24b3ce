// Monitor assertions

module msl_monitor_sva #(
    parameter int SUB_BLOCKS = 1,
    parameter int W_INTERVAL = 24
) (
    input logic clk,
    input logic rst_n,
    input logic evm_add,
    input logic pevm_add,
    input logic fresh_q,
    input logic capture_q,
    input logic capture,
    input logic [W_INTERVAL-1:0] interval_cnt_q,
    input logic [31:0] pevm_num_q,
    input logic [31:0] pevm_num_result
);

  // Hold every check until a reset has been seen, because flops start random
  bit seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  wire checks_off = !rst_n || !seen_reset;

  // Pilot terms join only cycles whose EVM terms are added
  a_pilot_in_interval :
  assert property (@(posedge clk) disable iff (checks_off) pevm_add |-> evm_add);

  // The pilot count follows the interval count, P/32 per block at most
  a_pilot_count_bound :
  assert property (@(posedge clk) disable iff (checks_off)
    !fresh_q && !capture_q |-> pevm_num_q <= SUB_BLOCKS * interval_cnt_q);

  a_pilot_count_step :
  assert property (@(posedge clk) disable iff (checks_off) pevm_num_q % SUB_BLOCKS == 0);

  // The readback moves only with the EVM copy
  a_pilot_result_hold :
  assert property (@(posedge clk) disable iff (checks_off)
    !capture |=> $stable(pevm_num_result));

  a_known :
  assert property (@(posedge clk) disable iff (checks_off)
    !$isunknown({pevm_add, pevm_num_q, pevm_num_result}));

  c_pilot_capture :
  cover property (@(posedge clk) disable iff (checks_off) capture && pevm_num_q != 0);
  c_pilot_partial :
  cover property (@(posedge clk) disable iff (checks_off) evm_add && !pevm_add);

endmodule

bind msl_monitor msl_monitor_sva #(
    .SUB_BLOCKS(SUB_BLOCKS),
    .W_INTERVAL(W_INTERVAL)
) u_msl_monitor_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .evm_add        (evm_add),
    .pevm_add       (pevm_add),
    .fresh_q        (fresh_q),
    .capture_q      (capture_q),
    .capture        (capture),
    .interval_cnt_q (interval_cnt_q),
    .pevm_num_q     (pevm_num_q),
    .pevm_num_result(pevm_num_result)
);
