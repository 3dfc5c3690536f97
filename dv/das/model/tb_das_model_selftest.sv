module tb_das_model_selftest;

  import cfi_das_model_pkg::*;

  initial begin
    int failures;
    failures = cfi_das_model_selftest::run();
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d checks)", failures);
    $finish;
  end

endmodule
