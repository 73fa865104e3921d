// idn_test_fig_decode_latency: acceptance figures decode_latency_t72_cycles and
// decode_latency_clean_cycles on an idle block (in boot at t = 8, as
// decode_latency_t8_cycles_boot and decode_latency_clean_cycles_boot). Workload: one-sector
// reads (sector 3 of a preloaded page), one at a time, four with t = t_max and t_max errors
// in the sector and four with t = t_max and no error; AXI without latency or backpressure.
// The four error placements: random; spread evenly from the first codeword bit to the last
// (one error per buffer word where the codeword allows it, the last in the last partial
// beat); clustered in the last t_max bits (parity and the last partial beat); clustered in
// the first t_max bits. End points (doc/architecture.rst, "Latency end points"): from the
// rising edge at which the block takes the last byte of the sector's codeword from phy_rx
// (recorded by the PHY model when it puts the byte on the pins) to the rising edge of the
// codec response handshake inside idn_top that carries the command's tag and the sector
// (logged by idn_dv_rel_probe, bound into idn_top), in core cycles. The figure is the
// largest of the four reads. The time to the AXI AW handshake of the first write burst to
// the sector's host buffer is printed as well (decode_to_host_write_*), as information.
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

  // Codeword bit indices of the k-th error placement (count errors, codeword of n bits).
  function void placement(int unsigned k, int unsigned n, int unsigned count,
                          ref int unsigned idx[$]);
    bit used[int unsigned];
    idx.delete();
    case (k)
      1: for (int unsigned i = 0; i < count; i++) idx.push_back(i * (n - 1) / (count - 1));
      2: for (int unsigned i = 0; i < count; i++) idx.push_back(n - 1 - i);
      3: for (int unsigned i = 0; i < count; i++) idx.push_back(i);
      default: begin
        while (used.size() < count) begin
          int unsigned b;
          b = $urandom % n;
          if (!used.exists(b)) begin
            used[b] = 1;
            idx.push_back(b);
          end
        end
      end
    endcase
  endfunction

  task measure(int unsigned errs, output real worst, output real worst_host);
    int unsigned s;
    worst = 0;
    worst_host = 0;
    s = (PAGE_SECTORS > 3) ? 3 : PAGE_SECTORS - 1;
    for (int unsigned k = 0; k < 4; k++) begin
      idn_cmd c;
      int unsigned d;
      int unsigned ch;
      int unsigned idx[$];
      real t_last;
      real t_rel;
      real t_aw;
      d  = (k * DIES_PER_CH + (errs != 0)) % NUM_DIES;
      ch = d / DIES_PER_CH;
      env.preload_page(d, 130 + k, errs != 0, T_MAX);
      if (errs != 0) begin
        placement(k, MSG_BITS + par_bits(T_MAX), errs, idx);
        foreach (idx[i]) env.inject_flip(d, idn_ref_model::row_of(130 + k, 1), s, idx[i]);
      end
      c = env.new_read(d, 130 + k, errs != 0, 1 << s, T_MAX, 0, 0, 1);
      env.phy[ch].watch_log.delete();
      env.phy[ch].watch_col = sector_col(s, T_MAX) + cw_bytes(T_MAX) - 1;
      env.phy[ch].watch_on  = 1;
      env.axi.aw_log.delete();
      env.axi.record_aw = 1;
      idn_dv_cfg_pkg::rel_log.delete();
      idn_dv_cfg_pkg::rel_record = 1;
      env.fw.post(c, 0);
      env.fw.wait_cmd(c, 200000);
      env.phy[ch].watch_on = 0;
      env.axi.record_aw = 0;
      idn_dv_cfg_pkg::rel_record = 0;
      t_last = -1;
      foreach (env.phy[ch].watch_log[i])
      if (env.phy[ch].watch_log[i].die == d % DIES_PER_CH && env.phy[ch].watch_log[i].on_pins)
        t_last = env.phy[ch].watch_log[i].at_time;
      t_rel = -1;
      foreach (idn_dv_cfg_pkg::rel_log[i]) begin
        if (t_rel < 0 && idn_dv_cfg_pkg::rel_log[i].dec &&
            idn_dv_cfg_pkg::rel_log[i].tag == c.tag && idn_dv_cfg_pkg::rel_log[i].sector == s)
          t_rel = idn_dv_cfg_pkg::rel_log[i].at;
      end
      t_aw = -1;
      foreach (env.axi.aw_log[i]) begin
        if (t_aw < 0 && env.axi.aw_log[i].addr >= c.seg_addr[0] &&
            env.axi.aw_log[i].addr < c.seg_addr[0] + c.seg_len[0])
          t_aw = env.axi.aw_log[i].at;
      end
      if (t_last < 0 || t_rel < 0 || t_aw < 0 || t_rel < t_last) begin
        idn_dv_log::error($sformatf(
                          {
                            "fig_decode_latency: points not observed ",
                            "(beat %0.0f, release %0.0f, AW %0.0f)"
                          },
                          t_last,
                          t_rel,
                          t_aw
                          ));
        continue;
      end
      begin
        real cyc;
        real cyc_host;
        cyc = (t_rel - t_last) / 2500.0;
        cyc_host = (t_aw - t_last) / 2500.0;
        idn_dv_log::info($sformatf(
                         {
                           "fig_decode_latency: %0d errors, placement %0d: ",
                           "release %0.1f, host write %0.1f core cycles"
                         },
                         errs,
                         k,
                         cyc,
                         cyc_host
                         ));
        if (cyc > worst) worst = cyc;
        if (cyc_host > worst_host) worst_host = cyc_host;
      end
    end
  endtask

  virtual task body();
    real   w72;
    real   w0;
    real   h72;
    real   h0;
    string sfx;
    sfx = (CFG_NAME == "boot") ? "_boot" : "";
    measure(T_MAX, w72, h72);
    measure(0, w0, h0);
    figure($sformatf("decode_latency_t%0d_cycles%s", T_MAX, sfx), w72, "cycles", "<=", 400.0);
    figure($sformatf("decode_latency_clean_cycles%s", sfx), w0, "cycles", "<=", 24.0);
    idn_dv_log::info($sformatf(
                     {
                       "fig_decode_latency: decode_to_host_write_t%0d_cycles%s %0.2f, ",
                       "decode_to_host_write_clean_cycles%s %0.2f (information, no target)"
                     },
                     T_MAX,
                     sfx,
                     h72,
                     sfx,
                     h0
                     ));
  endtask
endclass
