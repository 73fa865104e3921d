// idn_test_fig_program_2plane: acceptance figure program_2plane_bytes_per_cycle. Workload:
// for every die, K pages (K = +FIG_PAGES, default 2) of blocks 2 and 3 (both planes) are
// programmed in order, plane 0 then plane 1 of each page, full masks, t = 40 (t_max in
// boot), random data; tPROG 12,000 cycles; AXI latency 125 host cycles, no backpressure;
// all programs posted at once over the four rings (die % 4). Figure: AXI read data bytes
// into the data buffers (descriptor fetches excluded) divided by the core cycles from the
// first to the last such beat. Also prints the peak of AXI read bursts outstanding under
// this workload (axi_reads_outstanding_peak, target the configuration's axi_max_reads).
class idn_test_fig_program_2plane extends idn_test_base;
  int unsigned pages = 2;

  function new(idn_env env_i);
    super.new(env_i, "fig_program_2plane");
  endfunction

  virtual function void setup();
    env.axi.fixed_lat = 1;
    env.axi.lat_fixed = 125;
    env.set_die_times(4000, 12000, 20000);
    env.fw.ring_log2 = '{8, 8, 8, 8};
    env.max_cycles = 2000000;
    drain_cycles = 2000000;
    if ($test$plusargs("FIG_PAGES")) void'($value$plusargs("FIG_PAGES=%d", pages));
  endfunction

  virtual task body();
    int unsigned t;
    real host_cycles;
    real core_cycles;
    t = (T_MAX >= 40) ? 40 : T_MAX;
    for (int unsigned pg = 0; pg < pages; pg++) begin
      for (int unsigned d = 0; d < NUM_DIES; d++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          env.fw.post(env.new_program(d, 2 + b, pg, t, 0, 1), d % 4, 0);
        end
      end
      for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    end
    env.fw.wait_idle(drain_cycles, "in the program figure workload");
    host_cycles = real'(env.axi.rd_data_last - env.axi.rd_data_first);
    core_cycles = host_cycles * 2.0 / 2.5;
    idn_dv_log::info($sformatf(
                     "fig_program_2plane: %0d data bytes over %0.0f core cycles",
                     env.axi.rd_data_bytes,
                     core_cycles
                     ));
    figure(cfg_fig("program_2plane_bytes_per_cycle"),
           (core_cycles > 0) ? real'(env.axi.rd_data_bytes) / core_cycles : 0.0, "bytes/cycle",
           ">=", 24.0);
    $display("figure: axi_reads_outstanding_peak%s %0d target >= %0d",
             (CFG_NAME == "boot") ? "_boot" : "", env.axi.rd_out_peak, CFG.axi_max_reads);
  endtask
endclass
