package mfh_unit_result_pkg;

  int unsigned passed = 0;
  int unsigned failed = 0;

  // One PASS or FAIL line per test, a failure with its reason after the name
  function automatic void test_result(string name, string failure, string detail = "");
    if (failure == "") begin
      $display("PASS %s%s", name, detail);
      passed++;
    end else begin
      $display("FAIL %s %s", name, failure);
      failed++;
    end
  endfunction

  // Failure reason from an error count, empty when there are none
  function automatic string count_failure(int unsigned count, string what = "mismatches");
    return count == 0 ? "" : $sformatf("%0d %s", count, what);
  endfunction

  // Total line of a bench. A run cut short by its watchdog counts one more failure.
  function automatic void print_totals(bit cut_short = 0);
    $display("%0d passed, %0d failed", passed, failed + cut_short);
  endfunction

endpackage
