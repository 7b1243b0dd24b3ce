// Reconfig flow

task automatic run_reconfig();
  finish(1'b0, "the reconfig flow is not built");
endtask
