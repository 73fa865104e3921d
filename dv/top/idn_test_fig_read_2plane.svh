// idn_test_fig_read_2plane: acceptance figure read_2plane_cache_bytes_per_cycle, in steady
// state. Workload: every die holds pages 0..K-1 (K = +FIG_PAGES, at least and by default
// 8) of blocks 0 and 1 (both planes) at t = 40 (t_max in boot) with 20 random bit errors
// per sector (t/2 in boot); tR 4,000 cycles; the AXI memory answers every burst 125 host
// cycles (100 core cycles) after its address or last write beat, with no backpressure.
// Each die is fed by a process of its own, in page order, plane 0 then plane 1 of each
// page (full masks, die d on ring d % 4), keeping num_tags / dies commands of the die in
// the block (8 in datacenter), so no die waits for a command while the others run; the
// first pairs go round the dies (page-major), one pair of every die per host cycle.
// Counted at the block's ports (idn_fig_meter): the window opens at the write response of
// the completion with which every die has completed its first read and closes at the
// one with which the first die completes its last; the figure is the bytes of the data
// write responses inside the window over its core cycles. Also printed: all data bytes
// over first post to last completion (read_2plane_post_to_completion_bytes_per_cycle), and
// the peak of AXI write bursts outstanding under this workload (read_2plane_writes_peak, no
// target: the block's write peak is fig_axi_writes' figure). Fails if a figure is above the
// ceiling of the DQ buses (four bytes per cycle per channel scaled by the sector's bytes per
// pitch of the packed page at t) or of the AXI write data path, or if the page-data bytes
// per sector on the DQ buses are not that pitch.
`include "idn_fig_meter.svh"
class idn_test_fig_read_2plane extends idn_test_base;
  int unsigned  pages       = 8;
  int unsigned  quota;
  int unsigned  t;
  idn_fig_meter meter;
  idn_cmd       cmds   [$];
  int unsigned  posted;

  function new(idn_env env_i);
    super.new(env_i, "fig_read_2plane");
  endfunction

  virtual function void setup();
    env.axi.fixed_lat = 1;
    env.axi.lat_fixed = 125;
    env.axi.check_wr_allowed = 1;
    env.set_die_times(4000, 12000, 20000);
    env.fw.ring_log2 = '{8, 8, 8, 8};
    env.max_cycles = 3000000;
    drain_cycles = 3000000;
    if ($test$plusargs("FIG_PAGES")) void'($value$plusargs("FIG_PAGES=%d", pages));
    if (pages < 8) pages = 8;
  endfunction

  // Commands of die d: index (d * pages + page) * 2 + plane in cmds.
  task feed_die(int unsigned d);
    int unsigned waited;
    waited = 0;
    for (int unsigned k = 0; k < 2 * pages; k += 2) begin
      // The first quota commands go round the dies, a pair of every die per host cycle
      // (page-major, as firmware fills the block); later ones when the die's older ones
      // are done, at most quota commands of the die in the block.
      if (k != 0 && k < quota) @(negedge env.apb_vif.clk);
      while (waited + quota < k + 2) begin
        env.fw.wait_cmd(cmds[d*2*pages+waited], 2000000);
        waited++;
      end
      for (int unsigned b = 0; b < 2; b++) begin
        idn_cmd c;
        c = env.new_read(d, b, k / 2, full_mask(), t, 0, 0, 1);
        cmds[d*2*pages+k+b] = c;
        env.fw.post(c, d % 4, 0);
        meter.track(c);
        posted++;
      end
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
    int unsigned errs;
    int unsigned per_die[NUM_DIES];
    longint unsigned open_at;
    longint unsigned close_at;
    longint unsigned first_post;
    longint unsigned win_bytes;
    longint unsigned all_bytes;
    longint unsigned sectors;
    real fig;
    real fig_all;
    real stride;
    real dq_ceiling;
    real axi_ceiling;
    t = (T_MAX >= 40) ? 40 : T_MAX;
    errs = (T_MAX >= 40) ? 20 : t / 2;
    quota = (NUM_TAGS / NUM_DIES) & ~1;
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      for (int unsigned pg = 0; pg < pages; pg++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          env.preload_page(d, b, pg, t);
          for (int unsigned s = 0; s < PAGE_SECTORS; s++)
          env.inject_random(d, idn_ref_model::row_of(b, pg), s, t, errs);
        end
      end
    end
    idn_dv_log::info(
        $sformatf(
        "fig_read_2plane: %0d pages per die loaded, %0d commands per die in the block", pages, quota
        ));
    meter = new(env);
    meter.start();
    cmds.delete();
    for (int unsigned i = 0; i < NUM_DIES * 2 * pages; i++) cmds.push_back(null);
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
    while (posted < NUM_DIES * 2 * pages) env.wait_cycles(64);
    env.fw.wait_idle(drain_cycles, "in the read figure workload");
    // Settle: the last completions' write responses.
    env.wait_cycles(1000);
    foreach (per_die[d]) per_die[d] = 2 * pages;
    meter.steady_window(per_die, open_at, close_at);
    meter.check_fed(open_at, close_at);
    first_post = cmds[0].posted_cycle;
    sectors = 0;
    foreach (cmds[i]) begin
      if (cmds[i].posted_cycle < first_post) first_post = cmds[i].posted_cycle;
      sectors += cmds[i].sectors();
      if (!cmds[i].done || cmds[i].cpl.status != ST_SUCCESS)
        idn_dv_log::error($sformatf("fig_read_2plane: %s did not succeed", cmds[i].describe()));
    end
    if (close_at <= open_at) begin
      idn_dv_log::error(
          $sformatf("fig_read_2plane: no steady window (opens %0d, closes %0d)", open_at, close_at
          ));
      close_at = open_at + 1;
    end
    win_bytes = meter.write_bytes(open_at, close_at);
    all_bytes = meter.write_bytes(0, 64'hFFFF_FFFF_FFFF_FFFF);
    fig = real'(win_bytes) / real'(close_at - open_at);
    fig_all = real'(all_bytes) / real'(meter.last_completion() - first_post);
    stride = real'(meter.all_data_beats()) / real'(sectors);
    dq_ceiling = idn_fig_meter::dq_data_ceiling(t);
    idn_fig_meter::check_pitch("fig_read_2plane", stride, t);
    axi_ceiling = real'(BUS_BYTES) * 2500.0 / 2000.0;
    idn_dv_log::info($sformatf(
                     {
                       "fig_read_2plane: %0d reads; window %0d..%0d (%0d cycles), %0d bytes in ",
                       "it; first post %0d, last completion %0d, %0d bytes; %0.1f DQ data bytes ",
                       "per sector; confirms 30h %0d, 31h %0d, 3Fh %0d, 32h %0d; unknown tags %0d"
                     },
                     cmds.size(),
                     open_at,
                     close_at,
                     close_at - open_at,
                     win_bytes,
                     first_post,
                     meter.last_completion(),
                     all_bytes,
                     stride,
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
                     ),
                     meter.unknown_tags
                     ));
    if (all_bytes != sectors * SECTOR_BYTES)
      idn_dv_log::error($sformatf(
                        "fig_read_2plane: %0d data bytes written with OKAY, %0d read",
                        all_bytes,
                        sectors * SECTOR_BYTES
                        ));
    idn_fig_meter::check_ceiling("read_2plane_cache_bytes_per_cycle", fig, dq_ceiling,
                                 "the DQ buses' data");
    idn_fig_meter::check_ceiling("read_2plane_cache_bytes_per_cycle", fig, axi_ceiling,
                                 "the AXI write data path");
    idn_fig_meter::check_ceiling("read_2plane_post_to_completion_bytes_per_cycle", fig_all,
                                 dq_ceiling, "the DQ buses' data");
    figure(cfg_fig("read_2plane_cache_bytes_per_cycle"), fig, "bytes/cycle", ">=", 26.0);
    $display("figure: %s %0.2f bytes/cycle (no target)", cfg_fig(
             "read_2plane_post_to_completion_bytes_per_cycle"), fig_all);
    $display("figure: %s %0d writes (no target)", cfg_fig("read_2plane_writes_peak"),
             env.axi.wr_out_peak);
  endtask
endclass
