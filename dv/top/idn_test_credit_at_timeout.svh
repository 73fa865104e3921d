// idn_test_credit_at_timeout: idn_test_credit_late_flush with the PHY model's stall ended at
// the time-out (hold_to_timeout): from t0 the transmit FIFO stalls under a program's data-in
// until the cycle after the channel's PEV_TIMEOUT, then the held entries play one per cycle,
// each with its credit. Those credits reach the adapter while it is stopped by the time-out
// and before the flush reaches its units, with the data-in's next entries waiting for them.
// Expected (the PHY adapter chapter, "Bounded waits": on expiry the adapter is stopped
// until a flush, no entry is written and no op is taken; "Flush": the flush writes no
// entry): no entry reaches the PHY from the cycle after the PEV_TIMEOUT through the end of
// the flush (the flush probe), the flush ends with every credit back and no expired wait;
// the rest as in credit_late_flush. Fails when a round's stall did not end after the
// PEV_TIMEOUT and before the flush started with entries owed (case not reached).
class idn_test_credit_at_timeout extends idn_test_credit_late_flush;
  static function idn_test_base make(idn_env env_i);
    idn_test_credit_at_timeout t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "credit_at_timeout");
    to_timeout = 1;
  endfunction
endclass
