// idn_test_ref_selftest: checks the reference model's own CRC-32 and BCH encoder against
// independent values before any test trusts them: the CRC-32/BZIP2 check value of
// "123456789", and the clean codewords of the galois-generated codec vectors of this
// configuration (dv/tests/cases/codec_<config>_t<t>.hex, "base" lines: data | metadata |
// CRC | parity), whose CRC and parity the model must reproduce bit for bit, at every t of
// the configuration (the main files and the short-plan files of the other t values; a
// missing file fails). Also checks that the model's parity sizes match idn_cfg_pkg, and
// the model's packed page layout (check_packed). Needs no block activity.
class idn_test_ref_selftest extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "ref_selftest");
  endfunction

  function int unsigned check_file(string path);
    int fd;
    int unsigned t;
    int unsigned nbase;
    string line;
    t = 0;
    nbase = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      idn_dv_log::error($sformatf("ref_selftest: cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() > 2 && line.substr(0, 1) == "t ") begin
        void'($sscanf(line, "t %d", t));
      end else if (line.len() > 5 && line.substr(0, 4) == "base ") begin
        int unsigned idx;
        string hex;
        byte unsigned cw[];
        byte unsigned par[];
        logic [31:0] crc;
        int unsigned msg;
        void'($sscanf(line, "base %d %s", idx, hex));
        cw = new[hex.len() / 2];
        foreach (cw[i]) cw[i] = 8'(hex.substr(2 * i, 2 * i + 1).atohex());
        if (cw.size() != cw_bytes(t)) begin
          idn_dv_log::error($sformatf(
                            "ref_selftest: %s base %0d has %0d bytes, expected %0d",
                            path,
                            idx,
                            cw.size(),
                            cw_bytes(
                                t
                            )
                            ));
          continue;
        end
        msg = SECTOR_BYTES + META_BYTES + 4;
        crc = idn_crc32_ref::compute(cw, 0, SECTOR_BYTES + META_BYTES);
        if (crc != {cw[msg-4], cw[msg-3], cw[msg-2], cw[msg-1]})
          idn_dv_log::error($sformatf("ref_selftest: %s base %0d CRC %h differs", path, idx, crc));
        env.model.bch.encode(cw, 0, msg, t, par);
        foreach (par[i]) begin
          if (par[i] != cw[msg+i]) begin
            idn_dv_log::error($sformatf(
                              "ref_selftest: t %0d base %0d parity byte %0d %h, %s %h",
                              t,
                              idx,
                              i,
                              par[i],
                              "galois",
                              cw[msg+i]
                              ));
            break;
          end
        end
        nbase++;
      end
    end
    $fclose(fd);
    idn_dv_log::info($sformatf("ref_selftest: %s: %0d codewords at t %0d compared", path, nbase, t
                     ));
    if (nbase == 0) idn_dv_log::error($sformatf("ref_selftest: no codeword in %s", path));
    return nbase;
  endfunction

  // The packed page layout of the model against the specification (doc/interfaces.rst,
  // "Packed flash pages"): the page sizes and packing units it states, the pitch from the
  // model's own parity size, and pages built by the model at several t: sector s's
  // data at column s * pitch (descrambled with the page keystream from that column), the
  // pad after each codeword and the columns past the last sector FFh; a raw page holds the
  // first pitch bytes of each host slot and nothing of the rest.
  function void check_packed();
    int unsigned want_page;
    int unsigned want_pack;
    int unsigned ts[$];
    want_page = (CFG_NAME == "boot") ? 2176 : 18688;
    want_pack = (CFG_NAME == "boot") ? 4 : 8;
    if (PAGE_BYTES != want_page || PACK_BYTES != want_pack)
      idn_dv_log::error($sformatf(
                        "ref_selftest: page %0d bytes, packing unit %0d; specified %0d, %0d",
                        PAGE_BYTES,
                        PACK_BYTES,
                        want_page,
                        want_pack
                        ));
    if (CFG_NAME != "boot" && pitch(40) != 1112)
      idn_dv_log::error($sformatf("ref_selftest: pitch at t = 40 is %0d, specified 1112", pitch(40)
                        ));
    for (int unsigned t = T_MIN; t <= T_MAX; t++) begin
      int unsigned cw;
      cw = SECTOR_BYTES + META_BYTES + 4 + (env.model.bch.parity_bits(t) + 7) / 8;
      if (pitch(t) != (cw + PACK_BYTES - 1) / PACK_BYTES * PACK_BYTES || pitch(t) < cw)
        idn_dv_log::error($sformatf(
                          "ref_selftest: pitch %0d at t %0d, codeword %0d", pitch(t), t, cw));
    end
    if (PAGE_SECTORS * pitch(T_MAX) > PAGE_BYTES)
      idn_dv_log::error("ref_selftest: the sectors at the pitch of t_max do not fit the page");
    ts = '{T_MIN, (T_MIN + T_MAX) / 2, T_MAX};
    foreach (ts[ti]) begin
      for (int raw = 0; raw < 2; raw++) begin
        idn_cmd c;
        byte unsigned data[];
        byte unsigned pg[];
        byte unsigned ks[];
        int state[];
        int unsigned bad;
        c = new();
        c.opcode = DESC_OP_PROGRAM;
        c.block = 6;
        c.page = 3;
        c.t = ts[ti];
        c.raw = (raw != 0);
        c.mask = full_mask();
        data = new[PAGE_SECTORS * (raw ? SLOT_BYTES : SECTOR_BYTES)];
        foreach (data[i]) data[i] = 8'($urandom);
        env.model.build_page(c, data, pg, state);
        env.model.page_keystream(idn_ref_model::row_of(6, 3), ks);
        bad = 0;
        if (pg.size() != PAGE_BYTES) bad++;
        for (int unsigned col = 0; col < PAGE_BYTES && pg.size() == PAGE_BYTES; col++) begin
          int unsigned  s;
          int unsigned  off;
          byte unsigned want;
          s   = col / pitch(c.t);
          off = col % pitch(c.t);
          if (s >= PAGE_SECTORS) begin
            if (pg[col] != 8'hFF) bad++;
          end else if (raw) begin
            if (pg[col] != data[s*SLOT_BYTES+off]) bad++;
          end else if (off >= cw_bytes(c.t)) begin
            if (pg[col] != 8'hFF) bad++;
          end else if (off < SECTOR_BYTES) begin
            want = data[s*SECTOR_BYTES+off];
            if ((pg[col] ^ ks[col]) != want) bad++;
          end
        end
        if (bad != 0)
          idn_dv_log::error($sformatf(
                            "ref_selftest: %s page at t %0d: %0d bytes off the packed layout",
                            raw ? "raw" : "ECC",
                            c.t,
                            bad
                            ));
      end
    end
    idn_dv_log::info("ref_selftest: packed page layout checked");
  endfunction

  // No block activity: only the model is exercised.
  virtual task run();
    body();
  endtask

  virtual task body();
    string dir;
    int unsigned ts[$];
    if (!idn_crc32_ref::self_check()) idn_dv_log::error("ref_selftest: CRC-32 check value wrong");
    for (int unsigned t = 1; t <= T_MAX; t++) begin
      if (env.model.bch.parity_bits(t) != par_bits(t))
        idn_dv_log::error($sformatf(
                          "ref_selftest: t %0d parity %0d bits, idn_cfg_pkg %0d",
                          t,
                          env.model.bch.parity_bits(
                              t
                          ),
                          par_bits(
                              t
                          )
                          ));
    end
    check_packed();
    dir = "dv/tests/cases";
    void'($value$plusargs("CASES_DIR=%s", dir));
    for (int unsigned t = T_MIN; t <= T_MAX; t++) ts.push_back(t);
    foreach (ts[i]) begin
      if (check_file($sformatf("%s/codec_%s_t%0d.hex", dir, CFG_NAME, ts[i])) == 0)
        idn_dv_log::error($sformatf("ref_selftest: no base codeword checked at t %0d", ts[i]));
    end
  endtask
endclass
