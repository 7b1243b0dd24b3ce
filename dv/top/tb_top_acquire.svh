// Acquire flow

task automatic run_acquire();
  finish(1'b0, "the acquire flow is not built");
endtask
