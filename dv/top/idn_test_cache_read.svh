// idn_test_cache_read: reads that the block should pipeline as cache reads. (a) Sequential
// pages of one block on one die, posted together: sequential cache read (31h) ended by
// 3Fh. (b) The same on both planes of a die: two-plane cache read. (c) Pages of one block
// in random order on one die: random cache read (00h-address-31h). (d) The last pages of a
// block followed by the first page of the next block of the plane: the die model fails a
// sequential cache read past the block's last page. Sectors carry t/2 random errors. The
// die model checks the ONFI rules of every cache read; the scoreboard checks every byte.
// The test fails when a die of (a), (b) or (c) saw no cache read of the expected kind or
// no 3Fh ending its chain (the cache-operation contract: 3Fh after the last read of a
// chain).
class idn_test_cache_read extends idn_test_base;
  int unsigned pages;

  function new(idn_env env_i);
    super.new(env_i, "cache_read");
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(2000, 900, 1500);
    foreach (env.dies[i]) env.dies[i].t_rcbsy = 30;
    pages = 6;
  endfunction

  function void preload(int unsigned d, int unsigned blk, int unsigned pg, int unsigned t);
    env.preload_page(d, blk, pg, t);
    for (int unsigned s = 0; s < PAGE_SECTORS; s++)
    env.inject_random(d, idn_ref_model::row_of(blk, pg), s, t, t / 2);
  endfunction

  virtual task body();
    int unsigned ds;
    int unsigned d2;
    int unsigned dr;
    int unsigned de;
    int unsigned order[$];
    int unsigned last;
    ds   = 0;
    d2   = (DIES_PER_CH + 1) % NUM_DIES;
    dr   = (NUM_DIES > 2) ? 2 % NUM_DIES : 1;
    de   = NUM_DIES - 1;
    last = CFG.pages_per_block - 1;
    // (a) sequential pages, one plane.
    for (int unsigned p = 0; p < pages; p++) preload(ds, 10, p, T_MAX);
    for (int unsigned p = 0; p < pages; p++)
      env.fw.post(env.new_read(ds, 10, p, full_mask(), T_MAX), 0, 0);
    // (b) sequential pages on both planes.
    for (int unsigned p = 0; p < pages; p++) begin
      preload(d2, 12, p, T_MIN);
      preload(d2, 13, p, T_MIN);
    end
    for (int unsigned p = 0; p < pages; p++) begin
      env.fw.post(env.new_read(d2, 12, p, full_mask(), T_MIN), 1, 0);
      env.fw.post(env.new_read(d2, 13, p, full_mask(), T_MIN), 1, 0);
    end
    // (c) one block in random order.
    order = '{5, 1, 3, 0, 4, 2};
    foreach (order[i]) preload(dr, 14, order[i], T_MAX);
    foreach (order[i]) env.fw.post(env.new_read(dr, 14, order[i], full_mask(), T_MAX), 2, 0);
    // (d) across the end of a block.
    for (int unsigned p = last - 2; p <= last; p++) preload(de, 16, p, T_MIN);
    preload(de, 18, 0, T_MIN);
    for (int unsigned p = last - 2; p <= last; p++)
      env.fw.post(env.new_read(de, 16, p, full_mask(), T_MIN), 3, 0);
    env.fw.post(env.new_read(de, 18, 0, full_mask(), T_MIN), 3, 0);
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    env.fw.wait_idle(drain_cycles, "after the cache reads");
    expect_cache(ds, "sequential", env.dies[ds].n_cache_seq - env.dies[ds].n_cache_random);
    expect_cache(ds, "last (3Fh)", env.dies[ds].n_cache_end);
    expect_cache(d2, "two-plane", env.dies[d2].n_cache_2plane);
    expect_cache(d2, "last (3Fh)", env.dies[d2].n_cache_end);
    expect_cache(dr, "random (00h-address-31h)", env.dies[dr].n_cache_random);
    expect_cache(dr, "last (3Fh)", env.dies[dr].n_cache_end);
    idn_dv_log::info($sformatf(
                     "cache_read: die %0d: %0d 31h, %0d 3Fh; die %0d: %0d random",
                     ds,
                     env.dies[ds].n_cache_seq,
                     env.dies[ds].n_cache_end,
                     dr,
                     env.dies[dr].n_cache_random
                     ));
  endtask

  function void expect_cache(int unsigned d, string kind, int unsigned n);
    if (n == 0) idn_dv_log::error($sformatf("cache_read: die %0d saw no %s cache read", d, kind));
  endfunction
endclass
