// idn_test_fig_decode_latency: acceptance figures decode_latency_t72_cycles and
// decode_latency_clean_cycles on an idle block. Workload: one-sector reads (sector 3 of a
// preloaded page), one at a time, four with t = t_max and t_max errors in the sector and
// four with t = t_max and no error; AXI without latency or backpressure. Observed points
// at the top level: from the core cycle the last byte of the sector's codeword is on
// phy_rx_i (PHY model) to the AXI AW handshake of the first write burst to the sector's
// host buffer (the sector released to the DMA). The figure is the largest of the four.
// This includes the front end's DMA start and the AXI clock-domain crossing, so it bounds
// the specification's latency (last codeword beat to the sector released) from above.
class idn_test_fig_decode_latency extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "fig_decode_latency");
  endfunction

  virtual function void setup();
    super.setup();
    env.axi.ar_ready_pct = 100;
    env.axi.aw_ready_pct = 100;
    env.axi.w_ready_pct = 100;
    env.axi.r_valid_pct = 100;
    env.axi.b_valid_pct = 100;
    env.axi.lat_min = 2;
    env.axi.lat_max = 2;
  endfunction

  task measure(int unsigned errs, output real worst);
    int unsigned s;
    worst = 0;
    s = (PAGE_SECTORS > 3) ? 3 : PAGE_SECTORS - 1;
    for (int unsigned k = 0; k < 4; k++) begin
      idn_cmd c;
      int unsigned d;
      int unsigned ch;
      real t_last;
      real t_aw;
      d  = (k * DIES_PER_CH + (errs != 0)) % NUM_DIES;
      ch = d / DIES_PER_CH;
      env.preload_page(d, 130 + k, errs != 0, T_MAX);
      if (errs != 0) env.inject_random(d, idn_ref_model::row_of(130 + k, 1), s, T_MAX, errs);
      c = env.new_read(d, 130 + k, errs != 0, 1 << s, T_MAX, 0, 0, 1);
      env.phy[ch].watch_log.delete();
      env.phy[ch].watch_col = s * SLOT_BYTES + cw_bytes(T_MAX) - 1;
      env.phy[ch].watch_on  = 1;
      env.axi.aw_log.delete();
      env.axi.record_aw = 1;
      env.fw.post(c, 0);
      env.fw.wait_cmd(c, 200000);
      env.phy[ch].watch_on = 0;
      env.axi.record_aw = 0;
      t_last = -1;
      foreach (env.phy[ch].watch_log[i])
      if (env.phy[ch].watch_log[i].die == d % DIES_PER_CH)
        t_last = env.phy[ch].watch_log[i].at_time;
      t_aw = -1;
      foreach (env.axi.aw_log[i]) begin
        if (t_aw < 0 && env.axi.aw_log[i].addr >= c.seg_addr[0] &&
            env.axi.aw_log[i].addr < c.seg_addr[0] + c.seg_len[0])
          t_aw = env.axi.aw_log[i].at;
      end
      if (t_last < 0 || t_aw < 0) begin
        idn_dv_log::error($sformatf(
                          "fig_decode_latency: points not observed (%0.0f, %0.0f)", t_last, t_aw));
        continue;
      end
      begin
        real cyc;
        cyc = (t_aw - t_last) / 2500.0;
        idn_dv_log::info($sformatf("fig_decode_latency: %0d errors: %0.1f core cycles", errs, cyc));
        if (cyc > worst) worst = cyc;
      end
    end
  endtask

  virtual task body();
    real w72;
    real w0;
    measure(T_MAX, w72);
    measure(0, w0);
    figure("decode_latency_t72_cycles", w72, "cycles", "<=", 400.0);
    figure("decode_latency_clean_cycles", w0, "cycles", "<=", 24.0);
  endtask
endclass
