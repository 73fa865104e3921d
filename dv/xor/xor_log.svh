// xor_log: error counting and messages of the XOR unit bench; the test fails on any error.
class xor_log;
  static int unsigned errors;

  static function void error(string msg);
    errors++;
    $display("%0t ERROR: %s", $time, msg);
  endfunction

  static function void info(string msg);
    $display("%0t INFO: %s", $time, msg);
  endfunction
endclass
