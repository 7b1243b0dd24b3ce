// Reset from X of one unit netlist

`timescale 1ns / 10ps

module tb_gate_reset;

  localparam integer RESET_CYCLES = 6;
  localparam integer CHECK_CYCLES = 64;
  localparam integer FLUSH_CYCLES = 32;
  localparam integer REPORT_LIMIT = 40;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg iso = 1'b1;
  integer cycle;
  integer unknown = 0;

  // Report one output found unknown
  task report;
    input [8*32-1:0] name;
    begin
      unknown = unknown + 1;
      if (unknown <= REPORT_LIMIT) $display("X or Z on %0s in cycle %0d", name, cycle);
    end
  endtask

  // Unit instance with idle inputs and its check_outputs task
  `include "gate_unit.vh"

  always #1.0 clk = ~clk;

  initial begin
    $display("%0s netlist: reset held for %0d cycles, control outputs checked for %0d cycles",
             `GATE_UNIT, RESET_CYCLES, CHECK_CYCLES);
    for (cycle = -RESET_CYCLES; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);

      // Release reset, then isolation one cycle later, in the order of msl_reset_sync
      if (cycle == 0) rst_n = 1'b1;
      if (cycle == 1) iso = 1'b0;

      // Check from the second cycle of reset on
      if (cycle >= 2 - RESET_CYCLES) check_outputs;
      if (cycle >= FLUSH_CYCLES) check_flushed;
      if (cycle == 0) $display("reset released, %0d unknown output samples in reset", unknown);
    end

    if (unknown == 0) $display("GATE RESET PASSED");
    else $display("GATE RESET FAILED with %0d unknown output samples", unknown);
    $finish;
  end

endmodule
