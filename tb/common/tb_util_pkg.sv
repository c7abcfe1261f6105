// tb_util_pkg: check counting and the one result line that the test runner reads.
package tb_util_pkg;

  int unsigned checks_run = 0;
  int unsigned checks_failed = 0;

  // Count one check; print the message when it fails.
  function automatic void check(bit condition, string message);
    checks_run++;
    if (!condition) begin
      checks_failed++;
      $display("CHECK FAILED at %0t: %s", $time, message);
    end
  endfunction

  // Self-tests of checkers only: a deliberate test bug was planted (on a copy of the data) and
  // the checker must flag it. The failures it raised since failed_before count as caught, not as
  // failures; a planted bug that raised none is a failure.
  function automatic void expect_planted(int unsigned failed_before, string what);
    checks_run++;
    if (checks_failed > failed_before) begin
      $display("planted difference caught (%0d failed checks expected here): %s",
               checks_failed - failed_before, what);
      checks_failed = failed_before;
    end else begin
      checks_failed++;
      $display("CHECK FAILED at %0t: planted difference not caught: %s", $time, what);
    end
  endfunction

  // Print the result line. A test that ran no check fails.
  function automatic void report(string test_name);
    if (checks_run == 0) begin
      $display("TB_RESULT FAIL %s: no checks ran", test_name);
    end else if (checks_failed != 0) begin
      $display("TB_RESULT FAIL %s: %0d of %0d checks failed", test_name, checks_failed, checks_run);
    end else begin
      $display("TB_RESULT PASS %s: %0d checks", test_name, checks_run);
    end
  endfunction

endpackage
