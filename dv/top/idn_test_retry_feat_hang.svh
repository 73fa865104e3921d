// idn_test_retry_feat_hang: a read retry whose feature write hangs is not counted (the
// faults and recovery chapter, "Completion fields", "Die busy too long"; the interface
// contract, nand_done_t.read_sent). The die stays busy after retry h's set features (R/B
// low, status not ready) until its FFh, so that retry's 00h-address-30h is never sent; the
// set features time-out (timeout_misc 1,500, 2,505 or 3,000) resets the die alone. Rounds
// over retry_max 1 to 3, the hung retry h = 1 .. retry_max (earlier retries read and fail
// decode), retry_first (wrapping the table), dies of every channel position. Expected
// (idn_test_retry_hang_base): ST_TIMEOUT with retries h - 1, no array read between the hung
// feature write and the FFh, the default written back after the FFh.
class idn_test_retry_feat_hang extends idn_test_retry_hang_base;
  function new(idn_env env_i);
    super.new(env_i, "retry_feat_hang", HANG_FEAT);
    // retry_max, hung retry, retry_first, timeout_misc, timeout_read
    rounds.push_back('{3, 1, 0, 2505, 3000});
    rounds.push_back('{1, 1, 5, 1500, 3000});
    rounds.push_back('{2, 1, 15, 3000, 3000});
    rounds.push_back('{3, 2, 14, 2505, 3000});
    rounds.push_back('{2, 2, 9, 1500, 3000});
    rounds.push_back('{3, 3, 15, 3000, 3000});
    rounds.push_back('{3, 1, 3, 1500, 3000});
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_retry_feat_hang t;
    t = new(env_i);
    return t;
  endfunction
endclass
