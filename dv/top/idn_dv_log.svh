// idn_dv_log: error and message counting for the whole environment. Every check calls
// error(); a test passes only when the count is zero at its end. A self-test that provokes
// an error on purpose sets expecting around the call: the message is printed as expected
// (the test itself takes the count back once it has seen the error).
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
endclass
