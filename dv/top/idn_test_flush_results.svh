// idn_test_flush_results: flush_decode_phases with its flush-result checks on (interface
// contract, "Flush results"): in every round neither read completes ST_PAIR_ERROR and
// ERR_CODEC_PAIR stays clear; the read cut by the flush completes SUCCESS with its data or
// ST_CHAN_RESET after exactly reissue_max re-issues (idn_test_flush_decode_phases).
class idn_test_flush_results extends idn_test_flush_decode_phases;
  static function idn_test_base make(idn_env env_i);
    idn_test_flush_results t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "flush_results");
    check_results = 1;
  endfunction
endclass
