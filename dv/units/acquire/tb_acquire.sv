// Chained model acquisition
module tb_acquire;
  import "DPI-C" function int msl_acquire_test(input int p, input string scenario);

  int p;
  string scenario;
  int failures;

  initial begin
    if (!$value$plusargs("p=%d", p)) p = 32;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "cold";

    // The model size comes from the plusarg, whatever RTL build this binary holds
    $display("acquisition of the chained model at P = %0d, scenario %s", p, scenario);
    failures = msl_acquire_test(p, scenario);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d acquisition checks failed", failures);
    $finish;
  end
endmodule
