// idn_test_fig_program_2plane: acceptance figure program_2plane_bytes_per_cycle, in steady
// state. Workload: sequential two-plane programs on every die: pages 0..K-1 (K =
// +FIG_PAGES, at least and by default 8) of blocks 2 and 3, plane 0 then plane 1 of each
// page, full masks, t = 40 (t_max in boot), random data; tPROG 12,000 cycles; AXI latency
// 125 host cycles (100 core cycles), no backpressure. Each die is fed by a process of its
// own (die d on ring d % 4), keeping num_tags / dies commands of the die in the block, so
// no die waits for a command while the others run; the first pairs go round the dies
// (page-major), one pair of every die per host cycle; +FIG_FILL_DIE_FIRST posts each die's
// first commands all at once, die after die, instead. Counted at the block's ports
// (idn_fig_meter): the window opens at the write response of the completion with which
// every die has completed its first program and closes at the one with which the first
// die completes its last; the figure is the bytes of the AXI read beats into the data
// buffers (descriptor fetches excluded) inside the window over its core cycles. Also
// printed: the data bytes of the programs completed inside the window over its cycles
// (program_2plane_completed_bytes_per_cycle), all data bytes over first post to last
// completion (program_2plane_post_to_completion_bytes_per_cycle), and the peak of AXI read
// bursts outstanding (axi_reads_outstanding_peak, target the configuration's
// axi_max_reads). Fails if a figure is above its path's ceiling: the AXI read data path;
// for completed bytes the DQ buses' data-in (four bytes per cycle per channel scaled by
// the sector's bytes per pitch of the packed page at t); for the AXI bytes that ceiling
// plus the data buffer's capacity spread over the window; and if the page-data bytes per
// sector on the DQ buses are not that pitch.
`include "idn_fig_meter.svh"
class idn_test_fig_program_2plane extends idn_test_base;
  int unsigned  pages          = 8;
  int unsigned  quota;
  int unsigned  t;
  idn_fig_meter meter;
  idn_cmd       cmds      [$];
  int unsigned  posted;
  bit           die_first;

  function new(idn_env env_i);
    super.new(env_i, "fig_program_2plane");
  endfunction

  virtual function void setup();
    env.axi.fixed_lat = 1;
    env.axi.lat_fixed = 125;
    env.set_die_times(4000, 12000, 20000);
    env.fw.ring_log2 = '{8, 8, 8, 8};
    env.max_cycles = 3000000;
    drain_cycles = 3000000;
    if ($test$plusargs("FIG_PAGES")) void'($value$plusargs("FIG_PAGES=%d", pages));
    if (pages < 8) pages = 8;
    die_first = $test$plusargs("FIG_FILL_DIE_FIRST");
  endfunction

  // Commands of die d: index (d * pages + page) * 2 + plane in cmds.
  task feed_die(int unsigned d);
    int unsigned waited;
    waited = 0;
    for (int unsigned k = 0; k < 2 * pages; k += 2) begin
      // The first quota commands go round the dies, a pair of every die per host cycle
      // (page-major, as firmware fills the block); later ones when the die's older ones
      // are done, at most quota commands of the die in the block.
      if (k != 0 && k < quota && !die_first) @(negedge env.apb_vif.clk);
      while (waited + quota < k + 2) begin
        env.fw.wait_cmd(cmds[d*2*pages+waited], 2000000);
        waited++;
      end
      for (int unsigned b = 0; b < 2; b++) begin
        idn_cmd c;
        c = env.new_program(d, 2 + b, k / 2, t, 0, 1);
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
    int unsigned per_die[NUM_DIES];
    longint unsigned open_at;
    longint unsigned close_at;
    longint unsigned first_post;
    longint unsigned axi_bytes;
    longint unsigned done_bytes;
    longint unsigned all_bytes;
    longint unsigned sectors;
    real cycles;
    real fig;
    real fig_done;
    real fig_all;
    real stride;
    real dq_ceiling;
    real axi_ceiling;
    real buf_share;
    t = (T_MAX >= 40) ? 40 : T_MAX;
    quota = (NUM_TAGS / NUM_DIES) & ~1;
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
    env.fw.wait_idle(drain_cycles, "in the program figure workload");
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
        idn_dv_log::error($sformatf("fig_program_2plane: %s did not succeed", cmds[i].describe()));
    end
    if (close_at <= open_at) begin
      idn_dv_log::error(
          $sformatf(
          "fig_program_2plane: no steady window (opens %0d, closes %0d)", open_at, close_at));
      close_at = open_at + 1;
    end
    cycles = real'(close_at - open_at);
    axi_bytes = meter.read_bytes(open_at, close_at);
    done_bytes = meter.completed_bytes(open_at, close_at);
    all_bytes = meter.read_bytes(0, 64'hFFFF_FFFF_FFFF_FFFF);
    fig = real'(axi_bytes) / cycles;
    fig_done = real'(done_bytes) / cycles;
    fig_all = real'(all_bytes) / real'(meter.last_completion() - first_post);
    stride = real'(meter.all_data_beats()) / real'(sectors);
    dq_ceiling = idn_fig_meter::dq_data_ceiling(t);
    idn_fig_meter::check_pitch("fig_program_2plane", stride, t);
    axi_ceiling = real'(BUS_BYTES) * 2500.0 / 2000.0;
    buf_share   = real'(CFG.buf_sectors * SECTOR_BYTES) / cycles;
    idn_dv_log::info($sformatf(
                     {
                       "fig_program_2plane: %0d programs; window %0d..%0d (%0d cycles), %0d ",
                       "AXI bytes and %0d bytes completed in it; first post %0d, last ",
                       "completion %0d, %0d AXI bytes; %0.1f DQ data bytes per sector; ",
                       "confirms 10h %0d, 11h %0d, 15h %0d; unknown tags %0d"
                     },
                     cmds.size(),
                     open_at,
                     close_at,
                     close_at - open_at,
                     axi_bytes,
                     done_bytes,
                     first_post,
                     meter.last_completion(),
                     all_bytes,
                     stride,
                     meter.confirm_count(
                         8'h10
                     ),
                     meter.confirm_count(
                         8'h11
                     ),
                     meter.confirm_count(
                         8'h15
                     ),
                     meter.unknown_tags
                     ));
    if (all_bytes != sectors * SECTOR_BYTES)
      idn_dv_log::error($sformatf(
                        "fig_program_2plane: %0d data bytes read from AXI, %0d programmed",
                        all_bytes,
                        sectors * SECTOR_BYTES
                        ));
    idn_fig_meter::check_ceiling("program_2plane_bytes_per_cycle", fig, axi_ceiling,
                                 "the AXI read data path");
    idn_fig_meter::check_ceiling("program_2plane_bytes_per_cycle", fig, dq_ceiling + buf_share,
                                 "the DQ buses' data-in plus the data buffer over the window");
    idn_fig_meter::check_ceiling("program_2plane_completed_bytes_per_cycle", fig_done, dq_ceiling,
                                 "the DQ buses' data-in");
    idn_fig_meter::check_ceiling("program_2plane_post_to_completion_bytes_per_cycle", fig_all,
                                 dq_ceiling, "the DQ buses' data-in");
    figure(cfg_fig("program_2plane_bytes_per_cycle"), fig, "bytes/cycle", ">=", 24.0);
    $display("figure: %s %0.2f bytes/cycle (no target)", cfg_fig(
             "program_2plane_completed_bytes_per_cycle"), fig_done);
    $display("figure: %s %0.2f bytes/cycle (no target)", cfg_fig(
             "program_2plane_post_to_completion_bytes_per_cycle"), fig_all);
    $display("figure: axi_reads_outstanding_peak%s %0d target >= %0d",
             (CFG_NAME == "boot") ? "_boot" : "", env.axi.rd_out_peak, CFG.axi_max_reads);
  endtask
endclass
