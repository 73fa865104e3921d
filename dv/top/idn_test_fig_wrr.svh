// idn_test_fig_wrr: ring shares of the weighted round-robin against the ring weights, where
// service is decided: the descriptors handed over from the fetch unit to validation
// (idn_dv_hand_probe), in steady state with every ring kept topped up from its own tag
// pool (idn_test_ring_base). Weights 4, 3, 2, 1; REG_ARB_BURST 2 for every ring; rings of
// 256 entries; AXI without latency or backpressure. Workload: one-sector reads with t = 0,
// which validation refuses (ST_BAD_T, no data moved): each completes as soon as it is
// validated, so its tag comes back within a few hundred cycles and the rings stay topped
// up while the hand-over runs at the rate of validation. Commands that run on the dies
// hold their tags for the whole NAND operation, so with them every tag is in flight, the
// rings are empty and a ring is served as soon as a tag of its pool comes back: the
// shares would then follow the pools, never the weights. Window: WINDOW hand-overs (2,000
// datacenter, 400 boot, 200 and 40 whole turns of the weights) after the first
// 2 * num_tags. Figure: the largest relative deviation of a ring's share of the window's
// descriptors from its weight's share, in percent (wrr_share_error_percent, target <= 5;
// _boot in boot). Also printed: the fewest commands of each ring posted and not yet
// completed during the window (a ring that ran out shows 0).
class idn_test_fig_wrr extends idn_test_ring_base;
  int unsigned weight[4] = '{4, 3, 2, 1};
  int unsigned window_n;

  function new(idn_env env_i);
    super.new(env_i, "fig_wrr");
    window_n = (CFG_NAME == "boot") ? 400 : 2000;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.ring_weight = weight;
    env.axi.ar_ready_pct = 100;
    env.axi.aw_ready_pct = 100;
    env.axi.w_ready_pct = 100;
    env.axi.r_valid_pct = 100;
    env.axi.b_valid_pct = 100;
    env.axi.lat_min = 2;
    env.axi.lat_max = 2;
    env.max_cycles = 3000000;
    drain_cycles = 400000;
  endfunction

  // A one-sector read that validation refuses (t = 0, below t_min).
  virtual function idn_cmd make_ring_cmd();
    return env.new_read($urandom % NUM_DIES, 200 + $urandom % 600, $urandom % CFG.pages_per_block,
                        1, 0);
  endfunction

  virtual task body();
    int unsigned n[4];
    longint unsigned bytes[4];
    longint unsigned cycles;
    int unsigned lo;
    int unsigned wsum;
    int unsigned total;
    real worst;
    env.apb.write(REG_ARB_BURST, 32'h0000_2222);
    idn_dv_cfg_pkg::hand_log.delete();
    idn_dv_cfg_pkg::hand_record = 1;
    start_feeders(4'b1111);
    lo = 2 * NUM_TAGS;
    wait_hand(0, lo, 400000, "before the window");
    watch_out = 1;
    wait_hand(lo, window_n, 400000, "in the window");
    watch_out = 0;
    stop_feeders("after the ring-share workload");
    idn_dv_cfg_pkg::hand_record = 0;
    window(lo, lo + window_n + 1, n, bytes, cycles);
    wsum = 0;
    foreach (weight[r]) wsum += weight[r];
    total = 0;
    foreach (n[r]) total += n[r];
    worst = 0.0;
    foreach (n[r]) begin
      real want;
      real got;
      real dev;
      want = real'(weight[r]) / real'(wsum);
      got  = (total != 0) ? real'(n[r]) / real'(total) : 0.0;
      dev  = (got > want ? got - want : want - got) * 100.0 / want;
      if (dev > worst) worst = dev;
      idn_dv_log::info($sformatf(
                       {
                         "fig_wrr: ring %0d weight %0d: %0d of %0d hand-overs (%0.2f %%), ",
                         "at least %0d out"
                       },
                       r,
                       weight[r],
                       n[r],
                       total,
                       got * 100.0,
                       feed_min_out[r]
                       ));
    end
    idn_dv_log::info($sformatf(
                     {
                       "fig_wrr: window of %0d hand-overs in %0d cycles ",
                       "(%0d %0d %0d %0d bytes charged)"
                     },
                     total,
                     cycles,
                     bytes[0],
                     bytes[1],
                     bytes[2],
                     bytes[3]
                     ));
    if (total != window_n)
      idn_dv_log::error($sformatf(
                        "fig_wrr: %0d hand-overs in the window, %0d expected", total, window_n));
    figure(cfg_fig("wrr_share_error_percent"), worst, "percent", "<=", 5.0);
  endtask
endclass
