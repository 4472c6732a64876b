// ============================================================================
// el_report.svh : error counting and pass/fail verdict
// ============================================================================

class el_report;
  static int    errors      = 0;
  static int    error_limit = 20;
  static string test_name   = "test";

  static function void error(string text);
    errors++;
    $display("ERROR %0t %s: %s", $time, test_name, text);
    if (errors >= error_limit) begin
      $display("FAIL %s: stopped after %0d errors", test_name, errors);
      $fatal(1, "error limit");
    end
  endfunction

  static function void note(string text);
    $display("NOTE  %0t %s: %s", $time, test_name, text);
  endfunction

  static function void check(bit condition, string text);
    if (!condition) error(text);
  endfunction

  // Ends the run; a failing run leaves through $fatal so the exit code is 1.
  static function void finish();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  endfunction
endclass
