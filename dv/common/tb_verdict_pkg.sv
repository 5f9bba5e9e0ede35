// =============================================================================
// tb_verdict_pkg.sv: end-of-test verdict of the unit testbenches
// =============================================================================

package tb_verdict_pkg;

  // The test runner reads the verdict line, and the fatal exit keeps a failed
  // test from ending with status 0
  task automatic end_test(int errors, string reason);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", reason);
      $fatal(1, "test failed");
    end
  endtask

endpackage
