// idn_test_fig_wrr: ring shares of the weighted round-robin descriptor fetch against the
// ring weights with all four rings busy. Weights 4, 3, 2, 1; rings of 256 entries; a
// quarter of the tags per ring (64 datacenter, 4 boot) of one-sector reads of erased pages
// (random die, block and page; they complete ERASED) are posted into every ring before the
// four doorbells, so every ring has work from the first fetch and no post waits for a tag
// (a post that waits for a tag would set the rings' shares by the firmware's posting
// order). The AXI model logs the ring of every descriptor fetched. Window: the first
// (per ring / weight of ring 0) whole turns of the weights, so every ring still has
// descriptors posted until its end. Figure: the largest relative deviation of a ring's
// share of the window's fetches from its weight's share, in percent
// (wrr_share_error_percent, target <= 5; _boot suffix in boot).
class idn_test_fig_wrr extends idn_test_base;
  int unsigned per_ring = NUM_TAGS / 4;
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
    int unsigned window;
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
    // The window: whole turns while ring 0, the heaviest, still has descriptors posted.
    wsum = 0;
    foreach (weight[r]) wsum += weight[r];
    window = (per_ring / weight[0]) * wsum;
    foreach (seen[r]) seen[r] = 0;
    total = 0;
    foreach (env.axi.fetch_log[i]) begin
      int unsigned r;
      if (total == window) break;
      r = env.axi.fetch_log[i];
      seen[r]++;
      total++;
    end
    worst = 0.0;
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
    if (total < window)
      idn_dv_log::error($sformatf("fig_wrr: only %0d of %0d descriptor fetches seen", total, window
                        ));
    figure(cfg_fig("wrr_share_error_percent"), worst, "percent", "<=", 5.0);
  endtask
endclass
