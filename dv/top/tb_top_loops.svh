// Loops flow

task automatic run_loops();
  finish(1'b0, "the loops flow is not built");
endtask
