// idn_test_fig_wrr: ring shares of the weighted round-robin descriptor fetch against the
// ring weights with all four rings busy. Weights 4, 3, 2, 1; rings of 256 entries; 120
// one-sector reads of erased pages (random die, block and page; they complete ERASED) are
// posted into every ring before the four doorbells, so every ring has work from the first
// fetch. The AXI model logs the ring of every descriptor fetched. Window: from the first
// fetch to the fetch of the last descriptor of the first ring to run empty. Figure: the
// largest relative deviation of a ring's share of the window's fetches from its weight's
// share, in percent (wrr_share_error_percent, target <= 5; _boot suffix in boot).
class idn_test_fig_wrr extends idn_test_base;
  int unsigned per_ring = 120;
  int unsigned weight[4] = '{4, 3, 2, 1};

  function new(idn_env env_i);
    super.new(env_i, "fig_wrr");
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.ring_log2 = '{8, 8, 8, 8};
    env.fw.ring_weight = weight;
    env.max_cycles = 3000000;
    drain_cycles = 2000000;
    env.axi.fetch_watch = 1;
    env.axi.fetch_base = idn_fw_driver::RING_BASE;
    env.axi.fetch_step = idn_fw_driver::RING_STEP;
  endfunction

  virtual task body();
    int unsigned seen[4];
    int unsigned total;
    int unsigned wsum;
    real worst;
    for (int unsigned i = 0; i < per_ring; i++) begin
      for (int unsigned r = 0; r < 4; r++) begin
        idn_cmd c;
        c = env.new_read($urandom % NUM_DIES, 200 + $urandom % 600, $urandom % CFG.pages_per_block,
                         1, T_MIN);
        env.fw.post(c, r, 0);
      end
    end
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    env.fw.wait_idle(drain_cycles, "in the ring-share workload");
    // The window ends with the last descriptor of the first ring to run empty.
    foreach (seen[r]) seen[r] = 0;
    total = 0;
    foreach (env.axi.fetch_log[i]) begin
      int unsigned r;
      r = env.axi.fetch_log[i];
      seen[r]++;
      total++;
      if (seen[r] == per_ring) break;
    end
    wsum  = 0;
    worst = 0.0;
    foreach (weight[r]) wsum += weight[r];
    foreach (seen[r]) begin
      real want;
      real got;
      real dev;
      want = real'(weight[r]) / real'(wsum);
      got  = (total != 0) ? real'(seen[r]) / real'(total) : 0.0;
      dev  = (got > want ? got - want : want - got) * 100.0 / want;
      if (dev > worst) worst = dev;
      idn_dv_log::info($sformatf(
                       "fig_wrr: ring %0d weight %0d: %0d of %0d fetches in the window",
                       r,
                       weight[r],
                       seen[r],
                       total
                       ));
    end
    if (total < 4 * per_ring / 2)
      idn_dv_log::error($sformatf("fig_wrr: only %0d descriptor fetches seen", total));
    figure(cfg_fig("wrr_share_error_percent"), worst, "percent", "<=", 5.0);
  endtask
endclass
