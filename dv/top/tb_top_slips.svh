// Slips flow

task automatic run_slips();
  finish(1'b0, "the slips flow is not built");
endtask
