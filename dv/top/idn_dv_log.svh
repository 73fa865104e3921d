// idn_dv_log: error and message counting for the whole environment. Every check calls
// error(); a test passes only when the count is zero at its end. A self-test that provokes
// an error on purpose sets expecting around the call: the message is printed as expected
// (the test itself takes the count back once it has seen the error). With +IDN_VERBOSE=1
// the firmware driver prints every command it posts and every completion it reaps, and the
// die models every array operation they start (verbose()).
class idn_dv_log;
  static int unsigned errors = 0;
  static int unsigned warnings = 0;
  static int unsigned max_print = 40;
  static bit expecting = 0;

  static function void error(string msg);
    if (expecting) begin
      $display("%0t EXPECTED ERROR: %s", $time, msg);
      errors++;
      return;
    end
    errors++;
    if (errors <= max_print) $display("%0t ERROR: %s", $time, msg);
    if (errors == max_print) $display("%0t ERROR: further errors not printed", $time);
  endfunction

  static function void warning(string msg);
    warnings++;
    if (warnings <= max_print) $display("%0t WARNING: %s", $time, msg);
  endfunction

  static function void info(string msg);
    $display("%0t INFO: %s", $time, msg);
  endfunction

  // +IDN_VERBOSE=<n>, read at the first call; 0 (quiet) without it.
  static int verbose_level = -1;

  static function bit verbose();
    if (verbose_level < 0) begin
      verbose_level = 0;
      void'($value$plusargs("IDN_VERBOSE=%d", verbose_level));
    end
    return verbose_level > 0;
  endfunction

  static function void note(string msg);
    $display("%0t VERBOSE: %s", $time, msg);
  endfunction
endclass
