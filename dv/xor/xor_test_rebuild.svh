// xor_test_rebuild: stripes built through the unit, then pages rebuilt from the others.
// Each round loses one page of the stripe (a data page or the parity page) and rebuilds a
// random sector mask: the member sectors of every other page are put in free slots (with
// random bytes past the metadata and after the XOR words; the slot's sector bits are the
// sector's) and absorbed in random order, several in flight, each slot reused after its
// XRSP_TAKEN. Variants per round: all
// members good; one member that will not deliver some sectors (XCMD_RB_FAIL); one member
// word with a double-bit buffer error. Every rebuilt sector is compared byte for byte with
// the lost page (data and metadata, zero past it), the sectors not rebuilt and the first
// failed member with XRSP_RB_END, and rebuild_busy_o with the context's state.
class xor_test_rebuild extends xor_test_base;
  int unsigned rounds = 6;
  int unsigned in_flight;
  // Free member slots per sector (a member's sector is its slot's sector bits).
  int unsigned scratch[PAGE_SECTORS][$];

  function new(xor_env env_i);
    super.new(env_i, "rebuild");
    void'($value$plusargs("XOR_ROUNDS=%d", rounds));
  endfunction

  task rebuild(xor_page pages[$], int unsigned lost, int unsigned variant);
    xor_page members[$];
    int unsigned mask;
    int unsigned out_f;
    int unsigned pairs[$];  // {member index, sector}
    int unsigned fail_m;
    int unsigned fail_mask;
    int unsigned ecc_m;
    int unsigned ecc_s;
    int unsigned end_id;
    int unsigned sf[$];
    foreach (pages[i]) if (i != lost) members.push_back(pages[i]);
    mask = 1 + $urandom % ((1 << PAGE_SECTORS) - 1);
    alloc_frame(out_f);
    for (int unsigned i = 0; i < 2; i++) begin
      int unsigned f;
      alloc_frame(f);
      sf.push_back(f);
      for (int unsigned k = 0; k < n_sectors; k++) scratch[k].push_back(slot_of(f, k));
    end
    fail_m = $urandom % members.size();
    fail_mask = (variant == 1) ? (mask & (1 + $urandom % ((1 << PAGE_SECTORS) - 1))) : 0;
    ecc_m = $urandom % members.size();
    ecc_s = $urandom % PAGE_SECTORS;
    while (variant == 2 && !mask[ecc_s]) ecc_s = $urandom % PAGE_SECTORS;
    env.rb_start(0, out_f, mask, members.size());
    env.check_levels("after XCMD_RB_START");
    if (fail_mask != 0) env.rb_fail(0, members[fail_m].die, fail_mask);
    foreach (members[m]) begin
      for (int unsigned k = 0; k < n_sectors; k++) begin
        if (!mask[k]) continue;
        if (m == fail_m && fail_mask[k]) continue;
        pairs.push_back((m << 8) | k);
      end
    end
    pairs.shuffle();
    in_flight = 0;
    foreach (pairs[i]) begin
      int unsigned m;
      int unsigned k;
      int unsigned slot;
      m = pairs[i] >> 8;
      k = pairs[i] & 32'hFF;
      while (scratch[k].size() == 0) @(posedge env.vif.clk);
      slot = scratch[k].pop_front();
      env.put_member(slot, members[m].img[k]);
      if (variant == 2 && m == ecc_m && k == ecc_s)
        env.ecc_word[xor_env::key(slot, $urandom%XW)] = 1;
      begin
        int unsigned id;
        env.rb_member(0, members[m].die, slot, id);
        in_flight++;
        fork
          automatic int unsigned aid = id;
          automatic int unsigned aslot = slot;
          begin
            env.wait_resolved(aid, 20000, "XCMD_RB_MEMBER");
            scratch[aslot%PAGE_SECTORS].push_back(aslot);
            in_flight--;
          end
        join_none
      end
    end
    while (in_flight != 0) @(posedge env.vif.clk);
    // Every complete sector has been written: compare with the lost page.
    env.wait_kind_done(XRSP_SECTOR, 20000, "rebuild");
    for (int unsigned k = 0; k < n_sectors; k++) begin
      if (!env.model.rb[0].rebuilt[k]) continue;
      for (int unsigned w = 0; w < n_xw; w++) begin
        if (env.mem[xor_env::key(slot_of(out_f, k), w)] !== pages[lost].img[k][w]) begin
          xor_log::error($sformatf(
                         "%s: rebuilt sector %0d word %0d differs from the lost page", name, k, w));
          break;
        end
      end
    end
    env.rb_end(0, end_id);
    env.wait_resolved(end_id, 20000, "XCMD_RB_END");
    env.check_levels("after XRSP_RB_END");
    foreach (scratch[k]) scratch[k].delete();
    foreach (sf[i]) free_frame(sf[i]);
    free_frame(out_f);
    n_rebuilds_done++;
    xor_log::info($sformatf(
                  "%s: lost page %0d of %0d (die %0d), mask %h, variant %0d",
                  name,
                  lost,
                  pages.size(),
                  pages[lost].die,
                  mask,
                  variant
                  ));
  endtask

  virtual task body();
    for (int unsigned r = 0; r < rounds; r++) begin
      xor_page pages[$];
      xor_page par;
      int unsigned n;
      env.rsp_ready_pct = 40 + $urandom % 61;
      env.buf_ready_pct = 40 + $urandom % 61;
      env.buf_lat_max = 2 + $urandom % 8;
      n = 1 + $urandom % (NUM_DIES - 1);
      if (n > 6) n = 2 + $urandom % 5;
      run_stripe(r % NUM_STRIPES, n, 1 + $urandom % 3, 0, pages, par);
      pages.push_back(par);
      rebuild(pages, $urandom % pages.size(), r % 3);
    end
  endtask
endclass
