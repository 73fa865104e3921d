// idn_test_fig_random_4k: acceptance figure random_4k_dq_busy_percent. Workload: every die
// holds 8 preloaded pages of plane 0 (blocks 0 and 2, pages 0..3) at t = 40 (t_max in
// boot), no injected errors; tR 4,000 cycles; AXI latency 125 host cycles (100 core
// cycles), no backpressure. Random 4 KiB reads, one per die: a die executes one read at a
// time, a random page and a random aligned group of 4 sectors of 1 KiB (the whole page in
// boot), while the firmware keeps the die's next read already queued in the block (two
// commands of each die in the block; a new one is posted when the older completes), so
// the reaping and posting are outside the die's loop. The firmware turns cache read off
// (31h and 3Fh marked invalid in the opcode table) and all reads of a die are to one
// plane, so no read chains or pairs with the queued one; the test fails if a 31h, 3Fh or
// 32h confirm is seen. Counted at the PHY transmit interfaces (idn_fig_meter): per
// channel, the DQ beats carrying data, command or address bytes over four beats per core
// cycle, over 20,000 core cycles from the write response of the completion with which
// every die has completed a read. Figures: the lowest channel's percentage, and beside it
// the lowest channel's percentage of page-data beats alone (status bytes left out); every
// channel is printed too. Fails if a channel is above 100 %.
`include "idn_fig_meter.svh"
class idn_test_fig_random_4k extends idn_test_base;
  localparam int unsigned WINDOW = 20000;
  bit           stop;
  idn_fig_meter meter;

  function new(idn_env env_i);
    super.new(env_i, "fig_random_4k");
  endfunction

  virtual function void setup();
    env.axi.fixed_lat = 1;
    env.axi.lat_fixed = 125;
    env.set_die_times(4000, 12000, 20000);
    env.max_cycles = 1000000;
  endfunction

  function idn_cmd next_read(int unsigned d, int unsigned t);
    int unsigned groups;
    int unsigned group;
    int unsigned k;
    int unsigned mask;
    idn_cmd c;
    groups = (PAGE_SECTORS >= 4) ? PAGE_SECTORS / 4 : 1;
    k = $urandom % 8;
    group = $urandom % groups;
    mask = (PAGE_SECTORS >= 4) ? (4'hF << (4 * group)) : full_mask();
    c = env.new_read(d, 2 * (k % 2), k / 2, mask, t, 0, 0, 1);
    return c;
  endfunction

  // Two reads of the die in the block: one running, the next queued behind it.
  task die_loop(int unsigned d, int unsigned t);
    idn_cmd q[$];
    for (int unsigned i = 0; i < 2; i++) begin
      idn_cmd c;
      c = next_read(d, t);
      env.fw.post(c, d % 4, 0);
      meter.track(c);
      q.push_back(c);
    end
    while (!stop) begin
      idn_cmd c;
      env.fw.wait_cmd(q[0], 400000);
      void'(q.pop_front());
      if (stop) break;
      c = next_read(d, t);
      env.fw.post(c, d % 4, 0);
      meter.track(c);
      q.push_back(c);
    end
  endtask

  // The doorbells of all die loops from one process, so each ring's tail only moves forward.
  task doorbells();
    while (!stop) begin
      repeat (8) @(negedge env.apb_vif.clk);
      env.fw.ring_owed_doorbells();
    end
  endtask

  virtual task body();
    int unsigned t;
    int unsigned n;
    real lowest;
    real lowest_data;
    t = (T_MAX >= 40) ? 40 : T_MAX;
    for (int unsigned d = 0; d < NUM_DIES; d++)
      for (int unsigned k = 0; k < 8; k++) env.preload_page(d, 2 * (k % 2), k / 2, t);
    // Cache read off: the opcode table's 31h and 3Fh entries without their valid bit.
    env.apb.write(REG_OPCODE + 12'(4 * OPC_READ_CACHE_SEQ), 32'h31);
    env.apb.write(REG_OPCODE + 12'(4 * OPC_READ_CACHE_END), 32'h3F);
    meter = new(env);
    meter.start();
    meter.arm_dq_window(WINDOW);
    stop = 0;
    fork
      doorbells();
    join_none
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      automatic int unsigned dd = d;
      fork
        die_loop(dd, t);
      join_none
    end
    n = 0;
    while (!meter.win_done && n < 400000) begin
      env.wait_cycles(100);
      n += 100;
    end
    stop = 1;
    if (!meter.win_done) begin
      idn_dv_log::error($sformatf(
                        "fig_random_4k: window not complete (every die completed a read at %0d)",
                        meter.all_dies_at
                        ));
      return;
    end
    lowest = 100.0;
    lowest_data = 100.0;
    foreach (meter.win_beats[c]) begin
      real pct;
      real pct_data;
      pct = 100.0 * real'(meter.win_beats[c]) / real'(BEATS * meter.win_cycles);
      pct_data = 100.0 * real'(meter.win_data_beats[c]) / real'(BEATS * meter.win_cycles);
      $display("figure: %s %0.2f percent (no target)", cfg_fig(
               $sformatf("random_4k_dq_busy_percent_ch%0d", c)), pct);
      $display("figure: %s %0.2f percent (no target)", cfg_fig(
               $sformatf("random_4k_dq_data_busy_percent_ch%0d", c)), pct_data);
      idn_fig_meter::check_ceiling($sformatf("random_4k_dq_busy_percent_ch%0d", c), pct, 100.0,
                                   "four DQ beats per core cycle");
      if (pct < lowest) lowest = pct;
      if (pct_data < lowest_data) lowest_data = pct_data;
    end
    idn_dv_log::info($sformatf(
                     "fig_random_4k: window %0d..%0d, confirms 30h %0d, 31h %0d, 3Fh %0d, 32h %0d",
                     meter.win_start,
                     meter.win_start + meter.win_cycles,
                     meter.confirm_count(
                         8'h30
                     ),
                     meter.confirm_count(
                         8'h31
                     ),
                     meter.confirm_count(
                         8'h3F
                     ),
                     meter.confirm_count(
                         8'h32
                     )
                     ));
    if (meter.confirm_count(8'h31) + meter.confirm_count(8'h3F) + meter.confirm_count(8'h32) != 0)
      idn_dv_log::error("fig_random_4k: a cache or two-plane read ran in the one-read workload");
    figure(cfg_fig("random_4k_dq_busy_percent"), lowest, "percent", ">=", 80.0);
    $display("figure: %s %0.2f percent (no target)", cfg_fig("random_4k_dq_data_busy_percent"),
             lowest_data);
    env.fw.wait_idle(400000, "after the random 4 KiB window");
  endtask
endclass
