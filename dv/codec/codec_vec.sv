// codec_vec: one test vector from the galois reference. An encode vector carries the clean
// codeword (data, metadata, CRC, parity); a decode vector carries the received codeword
// bytes, the expected codeword after correction, the expected status and corrected count.
class codec_vec;

  string cfg_name;
  int t;
  int idx;
  string cls;  // error class, e.g. t_parity, t_plus1, erased_z24
  bit is_enc;
  int base;  // base sector index, -1 for an erased sector
  int cw_bytes;  // codeword_bytes(t)
  int nerr;  // bit errors injected
  int zeros;  // zero bits of the received bytes, as the generator counted
  sec_status_e exp_status;
  int exp_count;
  byte unsigned cw[];  // encode: clean codeword; decode: received codeword
  byte unsigned exp[];  // decode: expected codeword after correction

  function new();
  endfunction

  function string name();
    return $sformatf("%s t=%0d %s #%0d %s", cfg_name, t, is_enc ? "enc" : "dec", idx, cls);
  endfunction

  // Metadata bytes packed as in codec_job_t.meta: byte k in bits [8k+7:8k].
  function logic [8*META_BYTES-1:0] meta_field();
    logic [8*META_BYTES-1:0] meta;
    for (int k = 0; k < int'(META_BYTES); k++) begin
      meta[8*k+:8] = cw[SECTOR_BYTES+k];
    end
    return meta;
  endfunction

  // Zero bits of the received bytes: the zero_count a PHY adapter reports.
  function int count_zeros();
    int z;
    z = 0;
    for (int i = 0; i < cw_bytes; i++) begin
      z += 8 - $countones(cw[i]);
    end
    return z;
  endfunction

  // Decode vectors whose errors exceed t: they must never be delivered as clean data.
  function bit beyond_t();
    return !is_enc && base >= 0 && nerr > t;
  endfunction

  function bit is_erased_vec();
    return !is_enc && base < 0;
  endfunction

endclass
