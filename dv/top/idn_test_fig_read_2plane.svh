// idn_test_fig_read_2plane: acceptance figure read_2plane_cache_bytes_per_cycle. Workload:
// every die holds pages 0..K-1 (K = +FIG_PAGES, default 3) of blocks 0 and 1 (both
// planes) at t = 40 (t_max in boot) with 20 random bit errors per sector (t/2 in boot);
// tR 4,000 cycles; the AXI memory answers every burst 125 host cycles (100 core cycles)
// after its address or last write beat, with no backpressure. For each die the reads go
// in page order, plane 0 then plane 1 of each page, full 16-sector masks, all posted at
// once over the four rings (die % 4), at most 8 per die in the queue (256 tags). Figure:
// corrected data bytes of SUCCESS completions after the first one, divided by the core
// cycles from the first completion to the last. Also prints the peak of AXI write bursts
// outstanding under this workload (axi_writes_outstanding_peak, target the
// configuration's axi_max_writes).
class idn_test_fig_read_2plane extends idn_test_base;
  int unsigned pages = 3;

  function new(idn_env env_i);
    super.new(env_i, "fig_read_2plane");
  endfunction

  virtual function void setup();
    env.axi.fixed_lat = 1;
    env.axi.lat_fixed = 125;
    env.axi.check_wr_allowed = 1;
    env.set_die_times(4000, 12000, 20000);
    env.fw.ring_log2 = '{8, 8, 8, 8};
    env.max_cycles = 2000000;
    drain_cycles = 2000000;
    if ($test$plusargs("FIG_PAGES")) void'($value$plusargs("FIG_PAGES=%d", pages));
  endfunction

  virtual task body();
    int unsigned t;
    int unsigned errs;
    idn_cmd cmds[$];
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned bytes;
    int unsigned n_ok;
    t = (T_MAX >= 40) ? 40 : T_MAX;
    errs = (T_MAX >= 40) ? 20 : t / 2;
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      for (int unsigned pg = 0; pg < pages; pg++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          env.preload_page(d, b, pg, t);
          for (int unsigned s = 0; s < PAGE_SECTORS; s++)
          env.inject_random(d, idn_ref_model::row_of(b, pg), s, t, errs);
        end
      end
    end
    idn_dv_log::info("fig_read_2plane: pages loaded");
    for (int unsigned pg = 0; pg < pages; pg++) begin
      for (int unsigned d = 0; d < NUM_DIES; d++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          idn_cmd c;
          c = env.new_read(d, b, pg, full_mask(), t, 0, 0, 1);
          env.fw.post(c, d % 4, 0);
          cmds.push_back(c);
        end
      end
      for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    end
    env.fw.wait_idle(drain_cycles, "in the read figure workload");
    first_cycle = 64'hFFFF_FFFF_FFFF_FFFF;
    last_cycle  = 0;
    foreach (cmds[i]) begin
      if (!cmds[i].done) continue;
      if (cmds[i].completed_cycle < first_cycle) first_cycle = cmds[i].completed_cycle;
      if (cmds[i].completed_cycle > last_cycle) last_cycle = cmds[i].completed_cycle;
    end
    bytes = 0;
    n_ok  = 0;
    foreach (cmds[i]) begin
      if (cmds[i].done && cmds[i].cpl.status == ST_SUCCESS) begin
        n_ok++;
        if (cmds[i].completed_cycle != first_cycle) bytes += cmds[i].sectors() * SECTOR_BYTES;
      end
    end
    idn_dv_log::info($sformatf(
                     "fig_read_2plane: %0d reads, %0d SUCCESS, cycles %0d..%0d",
                     cmds.size(),
                     n_ok,
                     first_cycle,
                     last_cycle
                     ));
    figure(cfg_fig("read_2plane_cache_bytes_per_cycle"),
           (last_cycle > first_cycle) ? real'(bytes) / real'(last_cycle - first_cycle) : 0.0,
           "bytes/cycle", ">=", 26.0);
    $display("figure: axi_writes_outstanding_peak%s %0d target >= %0d",
             (CFG_NAME == "boot") ? "_boot" : "", env.axi.wr_out_peak, CFG.axi_max_writes);
  endtask
endclass
