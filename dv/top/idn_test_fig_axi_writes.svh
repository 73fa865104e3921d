// idn_test_fig_axi_writes: acceptance figure axi_writes_outstanding_peak, the most AXI write
// transactions the block keeps outstanding under host-write saturation. Workload: every die
// reads one sector at a time (t_min, no injected errors; tR 2,000 cycles) from pages 0..3 of
// blocks 0 and 1, FIG_READS reads per die (default 32), each read's sector (1,024 bytes;
// 512 in boot) scattered over eight equal segments, each in a 4 KiB page of its own at a
// random granule offset, so each sector leaves as eight short write bursts (two beats in
// datacenter, eight in boot) plus its completion.
// The AXI memory answers reads 125 host cycles after AR and holds every write response a
// random 300..500 host cycles (seeded) after the burst's last W beat, so write IDs stay held
// and new bursts wait for one. Each die is fed by a process of its own keeping
// num_tags / dies reads in the block. Counted at the block's AXI port by idn_fig_meter, over
// every write ID (data and completion bursts): the peak of transactions between AW and B
// handshakes (axi_writes_outstanding_peak, target the configuration's axi_max_writes) and
// its time average over the steady window, from the completion with which every die has
// completed its first read to the one with which the first die completes its last
// (axi_writes_outstanding_avg, printed). Fails if a read does not succeed, if the data
// bytes written are not the sectors read, or if the peak exceeds axi_max_writes (the
// memory model checks that too); the scoreboard checks every read's data.
`include "idn_fig_meter.svh"
class idn_test_fig_axi_writes extends idn_test_base;
  localparam int unsigned PAGES = 4;
  localparam int unsigned SEGS = SG_SEGMENTS;
  int unsigned  reads       = 32;
  int unsigned  quota;
  idn_fig_meter meter;
  idn_cmd       cmds   [$];
  int unsigned  posted;

  static function idn_test_base make(idn_env env_i);
    idn_test_fig_axi_writes t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "fig_axi_writes");
  endfunction

  virtual function void setup();
    env.axi.fixed_lat = 1;
    env.axi.lat_fixed = 125;
    env.axi.b_lat_min = 300;
    env.axi.b_lat_max = 500;
    env.axi.check_wr_allowed = 1;
    env.set_die_times(2000, 12000, 20000);
    env.fw.ring_log2 = '{8, 8, 8, 8};
    env.max_cycles = 3000000;
    drain_cycles = 3000000;
    if ($test$plusargs("FIG_READS")) void'($value$plusargs("FIG_READS=%d", reads));
    if (reads < 4) reads = 4;
  endfunction

  // The read's host copy in SEGS equal segments (granule multiples), each in its own 4 KiB
  // page at a random granule offset inside it; the buffer filled as new_read fills it.
  function void scatter(idn_cmd c);
    int unsigned total;
    int unsigned len;
    total = env.fw.data_bytes(c);
    len   = total / SEGS;
    if (len == 0 || len % GRANULE_BYTES != 0 || len * SEGS != total)
      idn_dv_log::error(
          $sformatf("fig_axi_writes: %0d bytes do not split in %0d granule segments", total, SEGS));
    c.seg_count = SEGS;
    for (int unsigned i = 0; i < SEGS; i++) begin
      int unsigned room;
      room = (4096 - len) / GRANULE_BYTES;
      c.seg_addr[i] = env.fw.alloc_pages(1) + GRANULE_BYTES * ($urandom % (room + 1));
      c.seg_len[i] = len;
    end
    env.fw.fill_pattern(c, 8'hA5);
  endfunction

  // Reads of die d: index d * reads + k in cmds; read k is sector (k / 8 + d) of page
  // (k / 2) % PAGES of block k % 2.
  task feed_die(int unsigned d);
    int unsigned waited;
    waited = 0;
    for (int unsigned k = 0; k < reads; k++) begin
      idn_cmd c;
      int unsigned s;
      if (k != 0 && k < quota) @(negedge env.apb_vif.clk);
      while (waited + quota < k + 1) begin
        env.fw.wait_cmd(cmds[d*reads+waited], 2000000);
        waited++;
      end
      s = (k / (2 * PAGES) + d) % PAGE_SECTORS;
      c = env.new_read(d, k % 2, (k / 2) % PAGES, 1 << s, T_MIN, 0, 0, 1);
      scatter(c);
      cmds[d*reads+k] = c;
      env.fw.post(c, d % 4, 0);
      meter.track(c);
      posted++;
    end
  endtask

  // The doorbells of all feeders from one process, so each ring's tail only moves forward.
  task doorbells();
    forever begin
      repeat (16) @(negedge env.apb_vif.clk);
      env.fw.ring_owed_doorbells();
    end
  endtask

  virtual task body();
    int unsigned per_die[NUM_DIES];
    longint unsigned open_at;
    longint unsigned close_at;
    longint unsigned all_bytes;
    longint unsigned sectors;
    real avg;
    quota = NUM_TAGS / NUM_DIES;
    for (int unsigned d = 0; d < NUM_DIES; d++)
      for (int unsigned pg = 0; pg < PAGES; pg++)
        for (int unsigned b = 0; b < 2; b++) env.preload_page(d, b, pg, T_MIN);
    idn_dv_log::info($sformatf(
                     "fig_axi_writes: %0d one-sector reads per die in %0d segments, %0d in the block",
                     reads,
                     SEGS,
                     quota
                     ));
    meter = new(env);
    meter.start();
    cmds.delete();
    for (int unsigned i = 0; i < NUM_DIES * reads; i++) cmds.push_back(null);
    posted = 0;
    fork
      doorbells();
    join_none
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      automatic int unsigned dd = d;
      fork
        feed_die(dd);
      join_none
    end
    while (posted < NUM_DIES * reads) env.wait_cycles(64);
    env.fw.wait_idle(drain_cycles, "in the write-saturation workload");
    // Settle: the last completions' write responses.
    env.wait_cycles(2000);
    foreach (per_die[d]) per_die[d] = reads;
    meter.steady_window(per_die, open_at, close_at);
    sectors = 0;
    foreach (cmds[i]) begin
      sectors += cmds[i].sectors();
      if (!cmds[i].done || cmds[i].cpl.status != ST_SUCCESS)
        idn_dv_log::error($sformatf("fig_axi_writes: %s did not succeed", cmds[i].describe()));
    end
    if (close_at <= open_at) begin
      idn_dv_log::error(
          $sformatf("fig_axi_writes: no steady window (opens %0d, closes %0d)", open_at, close_at));
      close_at = open_at + 1;
    end
    all_bytes = meter.write_bytes(0, 64'hFFFF_FFFF_FFFF_FFFF);
    avg = meter.wr_out_avg(open_at, close_at);
    idn_dv_log::info($sformatf(
                     {
                       "fig_axi_writes: %0d reads; window %0d..%0d (%0d cycles); %0d data bytes ",
                       "written; writes outstanding at the port: peak %0d, window average %0.2f ",
                       "(memory model's count: peak %0d); unknown tags %0d"
                     },
                     cmds.size(),
                     open_at,
                     close_at,
                     close_at - open_at,
                     all_bytes,
                     meter.wr_out_peak,
                     avg,
                     env.axi.wr_out_peak,
                     meter.unknown_tags
                     ));
    if (all_bytes != sectors * SECTOR_BYTES)
      idn_dv_log::error($sformatf(
                        "fig_axi_writes: %0d data bytes written with OKAY, %0d read",
                        all_bytes,
                        sectors * SECTOR_BYTES
                        ));
    if (meter.wr_out_peak > CFG.axi_max_writes)
      idn_dv_log::error($sformatf(
                        "fig_axi_writes: %0d writes outstanding, above axi_max_writes %0d",
                        meter.wr_out_peak,
                        CFG.axi_max_writes
                        ));
    if (meter.wr_out != 0)
      idn_dv_log::error($sformatf(
                        "fig_axi_writes: %0d writes still outstanding at the end", meter.wr_out));
    figure(cfg_fig("axi_writes_outstanding_peak"), real'(meter.wr_out_peak), "writes", ">=",
           real'(CFG.axi_max_writes));
    $display("figure: %s %0.2f writes (no target)", cfg_fig("axi_writes_outstanding_avg"), avg);
  endtask
endclass
