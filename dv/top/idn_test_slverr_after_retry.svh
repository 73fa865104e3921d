// idn_test_slverr_after_retry: SLVERR during a read retry, armed only once the retry has
// started. A full-page read whose sector s has t+1 errors on the first read only (so the
// block retries, retry_max 3) is posted; once the die has taken the retry's feature write
// (the retry has started, the first attempt's sectors are decoded) the host buffer of the
// command starts answering SLVERR on writes. The reference model predicts the read as if
// no AXI error came (one retry, the sector corrected on the second read); the completion
// must be AXI_ERROR with exactly the model's retries (at least one), once. The die then
// serves a read of the page normally. Rounds at t_min and t_max, sector first, last and
// middle of the page.
class idn_test_slverr_after_retry extends idn_test_base;
  static function idn_test_base make(idn_env env_i);
    idn_test_slverr_after_retry t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "slverr_after_retry");
  endfunction

  virtual function void setup();
    super.setup();
    env.max_cycles = 3000000;
  endfunction

  virtual task body();
    int unsigned secs[3];
    int unsigned rounds;
    secs   = '{0, PAGE_SECTORS - 1, PAGE_SECTORS / 2};
    rounds = 0;
    for (int unsigned r = 0; r < 6; r++) begin
      idn_cmd c;
      int unsigned d;
      int unsigned t;
      int unsigned s;
      int unsigned blk;
      int unsigned feats0;
      int unsigned n;
      d   = (5 * r + 2) % NUM_DIES;
      t   = (r % 2 == 0) ? T_MIN : T_MAX;
      s   = secs[r%3];
      blk = 60 + 2 * r;
      env.preload_page(d, blk, 0, t);
      env.inject_random(d, idn_ref_model::row_of(blk, 0), s, t, t + 1, 1);
      c = env.new_read(d, blk, 0, full_mask(), t, 0, 3);
      feats0 = env.dies[d].feat_log.size();
      env.fw.post(c, r % 4);
      // The model predicted the read without an AXI error: keep its retry count.
      if (!c.check_retries || c.exp_retries < 1)
        idn_dv_log::error($sformatf(
                          "slverr_after_retry: round %0d: model predicts %0d retries (checked %0d)",
                          r,
                          c.exp_retries,
                          c.check_retries
                          ));
      c.st_allowed.delete();
      c.st_allowed.push_back(ST_AXI_ERROR);
      c.check_masks = 0;
      c.check_counts = 0;
      c.check_flash = 0;
      c.note = "SLVERR after the retry started";
      n = 0;
      while (env.dies[d].feat_log.size() == feats0 && !c.done && n < 400000) begin
        env.wait_cycles(1);
        n++;
      end
      if (c.done || env.dies[d].feat_log.size() == feats0) begin
        idn_dv_log::error($sformatf(
                          "slverr_after_retry: round %0d: %s before any retry feature write",
                          r,
                          c.done ? "completed" : "no retry"
                          ));
      end else begin
        for (int unsigned i = 0; i < c.seg_count; i++)
        env.axi.add_error_range(c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], AXI_RESP_SLVERR, 0, 1);
        rounds++;
        env.cov.sample_event(idn_coverage::EV_RETRY_FEAT);
      end
      env.fw.wait_cmd(c, 400000);
      if (c.done && c.cpl.retries < 1)
        idn_dv_log::error(
            $sformatf(
            "slverr_after_retry: round %0d: completion shows %0d retries", r, c.cpl.retries));
      env.fw.wait_idle(200000, "after the read with SLVERR");
      env.axi.clear_error_ranges();
      env.fw.post(env.new_read(d, blk, 0, full_mask(), t), 0);
      env.fw.wait_idle(200000, "after the read of the page");
    end
    if (rounds != 6)
      idn_dv_log::error(
          $sformatf("slverr_after_retry: SLVERR armed during a retry in %0d of 6 rounds", rounds));
  endtask
endclass
