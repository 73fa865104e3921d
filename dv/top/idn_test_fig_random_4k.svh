// idn_test_fig_random_4k: acceptance figure random_4k_dq_busy_percent. Workload: every die
// holds 8 preloaded pages (blocks 0/1, pages 0..3) at t = 40 (t_max in boot), no injected
// errors; tR 4,000 cycles; AXI latency 125 host cycles, no backpressure. Each die has
// exactly one read outstanding: a random page and a random aligned group of 4 KiB
// (4 sectors of 1 KiB; the whole page in boot), posted again as soon as the previous one
// of the die completes. The window opens 8,000 core cycles after the first post and lasts
// 20,000 core cycles; per channel, the percentage of window cycles whose played PHY entry
// carries any strobe (we or re). Figure: the lowest channel's percentage.
class idn_test_fig_random_4k extends idn_test_base;
  bit stop;

  function new(idn_env env_i);
    super.new(env_i, "fig_random_4k");
  endfunction

  virtual function void setup();
    env.axi.fixed_lat = 1;
    env.axi.lat_fixed = 125;
    env.set_die_times(4000, 12000, 20000);
    env.max_cycles = 1000000;
  endfunction

  task die_loop(int unsigned d, int unsigned t);
    int unsigned group;
    int unsigned groups;
    groups = (PAGE_SECTORS >= 4) ? PAGE_SECTORS / 4 : 1;
    while (!stop) begin
      idn_cmd c;
      int unsigned k;
      int unsigned mask;
      k = $urandom % 8;
      group = $urandom % groups;
      mask = (PAGE_SECTORS >= 4) ? (4'hF << (4 * group)) : full_mask();
      c = env.new_read(d, k % 2, k / 2, mask, t, 0, 0, 1);
      env.fw.post(c, d % 4);
      env.fw.wait_cmd(c, 400000);
    end
  endtask

  virtual task body();
    int unsigned t;
    real lowest;
    t = (T_MAX >= 40) ? 40 : T_MAX;
    for (int unsigned d = 0; d < NUM_DIES; d++)
      for (int unsigned k = 0; k < 8; k++) env.preload_page(d, k % 2, k / 2, t);
    stop = 0;
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      automatic int unsigned dd = d;
      fork
        die_loop(dd, t);
      join_none
    end
    env.wait_cycles(8000);
    foreach (env.phy[c]) env.phy[c].in_window = 1;
    env.wait_cycles(20000);
    foreach (env.phy[c]) env.phy[c].in_window = 0;
    stop   = 1;
    lowest = 100.0;
    foreach (env.phy[c]) begin
      real pct;
      pct = 100.0 * real'(env.phy[c].win_busy) / real'(env.phy[c].win_cycles);
      idn_dv_log::info($sformatf("fig_random_4k: channel %0d DQ busy %0.1f%%", c, pct));
      if (pct < lowest) lowest = pct;
    end
    figure(cfg_fig("random_4k_dq_busy_percent"), lowest, "percent", ">=", 80.0);
    env.fw.wait_idle(400000, "after the random 4 KiB window");
  endtask
endclass
