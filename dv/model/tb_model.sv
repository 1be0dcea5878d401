// Self-test of the reference model, run as a simulation
module tb_model;
  import "DPI-C" function int gm_selftest();

  initial begin
    int failures;
    failures = gm_selftest();
    if (failures != 0) $display("TEST FAILED: %0d checks of the reference model failed", failures);
    else $display("TEST PASSED");
    $finish;
  end
endmodule
