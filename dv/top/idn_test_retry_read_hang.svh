// idn_test_retry_read_hang: a read retry whose own array read hangs is counted (the faults
// and recovery chapter, "Completion fields"; the interface contract, nand_done_t.read_sent:
// a retry whose read reached the die counts whatever ends it afterwards). Retry h's set
// features completes and its 00h-address-30h goes out, then the die stays busy in that
// array read until its FFh (the read time-out, timeout_read 2,000 to 3,000, resets the die
// alone). Rounds over retry_max 1 to 3, the hung retry h = 1 .. retry_max (earlier retries
// read and fail decode), retry_first (wrapping the table), timeout_misc 1,500, 2,505 and
// 3,000, dies of every channel position. Expected (idn_test_retry_hang_base): ST_TIMEOUT
// with retries h, the one hung array read (with its 30h) after retry h's feature write and
// before the FFh, the default written back after the FFh.
class idn_test_retry_read_hang extends idn_test_retry_hang_base;
  function new(idn_env env_i);
    super.new(env_i, "retry_read_hang", HANG_READ);
    // retry_max, hung retry, retry_first, timeout_misc, timeout_read
    rounds.push_back('{1, 1, 0, 2505, 3000});
    rounds.push_back('{3, 2, 6, 2505, 3000});
    rounds.push_back('{3, 1, 15, 1500, 2000});
    rounds.push_back('{2, 2, 14, 3000, 2500});
    rounds.push_back('{3, 3, 15, 1500, 3000});
    rounds.push_back('{2, 1, 8, 3000, 2000});
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_retry_read_hang t;
    t = new(env_i);
    return t;
  endfunction
endclass
