// ut_dv_report: error counting and the one result line of a test.
// Every check of the bench reports through error(); finish() prints exactly one line
// "RESULT: PASS <name>" or "RESULT: FAIL <name>: <first error>" and ends the simulation with
// $finish (pass) or $fatal (fail). Past max_errors the test ends at once. The self-tests
// of the bench's checks set capture: an error is then counted in captured (it shows that
// the check fired) and does not fail the test.
class ut_dv_report;
  static string test_name = "unnamed";
  static int    errors;
  static string first_error;
  static bit    finished;
  static int    max_errors = 20;
  static bit    verbose;
  static bit    capture;
  static int    captured;
  static string last_captured;

  static function void info(string msg);
    $display("INFO: %s", msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("DEBUG: %s", msg);
  endfunction

  static function void error(string msg);
    if (finished) return;
    if (capture) begin
      captured++;
      last_captured = msg;
      $display("INFO: check fired as expected: %s", msg);
      return;
    end
    errors++;
    if (errors == 1) first_error = msg;
    $display("ERROR: %s", msg);
    if (errors >= max_errors) begin
      finish();
    end
  endfunction

  // Check helper: report msg when cond is false; returns cond.
  static function bit check(bit cond, string msg);
    if (!cond) error(msg);
    return cond;
  endfunction

  // A check of a self-test itself: counted as an error also while capture is set.
  static function bit verify(bit cond, string msg);
    bit cap;
    if (cond) return 1'b1;
    cap     = capture;
    capture = 1'b0;
    error(msg);
    capture = cap;
    return 1'b0;
  endfunction

  static function void finish();
    if (finished) return;
    finished = 1'b1;
    if (errors == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1, "test failed");
    end
  endfunction
endclass
