// idn_test_cov_miscorrect: reads whose sector is miscorrected by the BCH decoder and
// caught by the CRC. For t at t_min, a middle value and t_max, the reference encoder's
// generator g_t(x), shifted to the first data bits of sector 0, is a codeword; the test
// flips every bit of its support except the first t. The stored word is then t bits from
// another codeword (the stored one plus the shifted g_t) and weight(g_t) - t bits (above
// t + 1) from the one written, so a bounded-distance decoder corrects it to the wrong
// codeword and the CRC-32 over data and metadata must fail: the completion must be
// CRC_ERROR, with sector 0 failed and the other sectors delivered and checked. The shift
// is chosen so that the reference CRC-32 sees the difference.
class idn_test_cov_miscorrect extends idn_test_base;
  // The factory's constructor of this test.
  static function idn_test_base make(idn_env env_i);
    idn_test_cov_miscorrect t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "cov_miscorrect");
  endfunction

  // Flips of sector s of row on die d at t; returns the number of flipped bits.
  function int unsigned inject_miscorrection(int unsigned d, int unsigned row, int unsigned s,
                                             int unsigned t);
    int unsigned p;
    int unsigned off;
    int unsigned kept;
    int unsigned flips;
    bit [idn_dv_cfg_pkg::MAX_PAR_BITS:0] g;
    p   = env.model.bch.gen_deg[t];
    g   = env.model.bch.gen[t];
    // Codeword bit off + i is the coefficient of g_t of degree p - i (bit 0 of the codeword
    // is the highest degree).
    off = 0;
    while (!crc_sees(g, p, off)) off += 8;
    kept  = 0;
    flips = 0;
    for (int unsigned i = 0; i <= p; i++) begin
      if (!g[p-i]) continue;
      if (kept < t) begin
        kept++;
        continue;
      end
      env.inject_flip(d, row, s, off + i);
      flips++;
    end
    return flips;
  endfunction

  // The CRC-32 of data and metadata differs between a message and the message plus g_t at
  // codeword bit off (the CRC is affine: the difference is CRC(e) xor CRC(0)).
  function bit crc_sees(bit [idn_dv_cfg_pkg::MAX_PAR_BITS:0] g, int unsigned p, int unsigned off);
    byte unsigned e[];
    byte unsigned z[];
    e = new[SECTOR_BYTES + META_BYTES];
    z = new[SECTOR_BYTES + META_BYTES];
    foreach (e[i]) begin
      e[i] = 0;
      z[i] = 0;
    end
    if (off + p >= 8 * (SECTOR_BYTES + META_BYTES)) begin
      idn_dv_log::error("cov_miscorrect: no shift of g_t inside data and metadata");
      return 1;
    end
    for (int unsigned i = 0; i <= p; i++) if (g[p-i]) e[(off+i)/8][7-((off+i)%8)] = 1'b1;
    return idn_crc32_ref::compute(e, 0, e.size()) != idn_crc32_ref::compute(z, 0, z.size());
  endfunction

  virtual task body();
    int unsigned ts[3];
    idn_cmd c[3];
    ts = '{T_MIN, (T_MIN + T_MAX) / 2, T_MAX};
    foreach (ts[i]) begin
      int unsigned d;
      int unsigned row;
      int unsigned flips;
      d   = (i * DIES_PER_CH + 1) % NUM_DIES;
      row = idn_ref_model::row_of(70, i);
      env.preload_page(d, 70, i, ts[i]);
      flips = inject_miscorrection(d, row, 0, ts[i]);
      if (flips <= ts[i] + 1)
        idn_dv_log::error(
            $sformatf("cov_miscorrect: weight of g_t at t = %0d gives %0d flips", ts[i], flips));
      c[i] = env.new_read(d, 70, i, full_mask(), ts[i]);
      env.fw.post(c[i], i);
      // The reference model allows UNCORRECTABLE or CRC_ERROR above t; the word is t bits
      // from another codeword, so only CRC_ERROR is right.
      c[i].st_allowed.delete();
      c[i].st_allowed.push_back(ST_CRC_ERROR);
      idn_dv_log::info($sformatf(
                       "cov_miscorrect: t = %0d, %0d bits flipped in sector 0 of %s",
                       ts[i],
                       flips,
                       c[i].describe()
                       ));
    end
    env.fw.wait_idle(400000, "after the miscorrected reads");
    foreach (c[i])
      if (c[i].done && c[i].cpl.status != ST_CRC_ERROR)
        idn_dv_log::error($sformatf(
                          "cov_miscorrect: %s completed with status %h, expected CRC_ERROR",
                          c[i].describe(),
                          c[i].cpl.status
                          ));
  endtask
endclass
