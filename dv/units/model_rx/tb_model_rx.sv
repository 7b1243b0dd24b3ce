// Whole-receiver model accuracy
module tb_model_rx;
  import "DPI-C" function int msl_rx_accuracy_test(input int p, input int warmup_blocks,
                                                   input int superframes);

  int warmup_blocks;
  int superframes;
  int failures;

  initial begin
    if (!$value$plusargs("warmup=%d", warmup_blocks)) warmup_blocks = 768;
    if (!$value$plusargs("superframes=%d", superframes)) superframes = 6;
    failures = 0;

    // Both shipped build sizes of the model, whatever RTL build this binary holds
    $display("measuring the fixed-point receiver penalty against its floating-point twin");
    failures += msl_rx_accuracy_test(128, warmup_blocks, superframes);
    failures += msl_rx_accuracy_test(64, warmup_blocks, superframes);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d formats over 0.3 dB or unmeasured", failures);
    $finish;
  end
endmodule
