// idn_test_mut_ring_page_cross: a descriptor fetch that crosses a 4 KiB page of host memory.
// Ring 1 has 128 entries (8 KiB, 4 KiB aligned), so entries 63 and 64 sit on either side of
// a page boundary. Erases fill entries 0 to 62 one doorbell at a time; then four reads
// (entries 63 to 66) are posted under one doorbell, so the front end's first fetch job
// starts at entry 63 and takes at least two descriptors (a prefetch depth of two or
// more): the DMA must split it at the page boundary. The AXI memory model fails the test on
// any burst that crosses 4 KiB; the scoreboard checks the reads' data and completions. The
// test fails when no fetch burst ended at the boundary with another starting at it (the
// fetch did not span the boundary, so the case was not run).
class idn_test_mut_ring_page_cross extends idn_test_base;
  localparam int unsigned RING = 1;
  localparam int unsigned RING_LOG2 = 7;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned CROSS_READS = 4;

  // Read address handshakes inside the ring: byte offset from the ring base and bytes.
  int unsigned ar_off  [$];
  int unsigned ar_bytes[$];

  // The factory's constructor of this test.
  static function idn_test_base make(idn_env env_i);
    idn_test_mut_ring_page_cross t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "mut_ring_page_cross");
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.ring_log2[RING] = RING_LOG2;
  endfunction

  // Records every read address handshake inside the ring (host clock, rising edge).
  task watch_fetches();
    longint unsigned base;
    longint unsigned size;
    base = env.fw.ring_base(RING);
    size = longint'(env.fw.ring_size(RING)) * DESC_BYTES;
    forever begin
      @(posedge env.axi_vif.clk);
      if (env.axi_vif.rst_n && env.axi_vif.req.ar_valid && env.axi_vif.rsp.ar_ready &&
          longint'(env.axi_vif.req.ar.addr) >= base &&
          longint'(env.axi_vif.req.ar.addr) < base + size) begin
        ar_off.push_back(int'(longint'(env.axi_vif.req.ar.addr) - base));
        ar_bytes.push_back((int'(env.axi_vif.req.ar.len) + 1) * BUS_BYTES);
      end
    end
  endtask

  virtual task body();
    int unsigned fill;
    bit ends_at;
    bit starts_at;
    fork
      watch_fetches();
    join_none
    // The first fetch job starts at the page's last entry, whatever the prefetch depth.
    fill = PAGE_BYTES / DESC_BYTES - 1;
    for (int unsigned i = 0; i < fill; i++)
      env.fw.post(env.new_erase(i % NUM_DIES, 2 * (i / NUM_DIES)), RING);
    env.fw.wait_idle(400000, "after the erases that fill the first page of the ring");
    if (env.fw.ring_tail[RING] != fill)
      idn_dv_log::error(
          $sformatf("mut_ring_page_cross: ring tail %0d, expected %0d", env.fw.ring_tail[RING], fill
          ));
    for (int unsigned i = 0; i < CROSS_READS; i++) begin
      int unsigned d;
      d = (i * DIES_PER_CH + 1) % NUM_DIES;
      env.preload_page(d, 60, i, T_MIN);
      env.fw.post(env.new_read(d, 60, i, full_mask(), T_MIN), RING, 0);
    end
    env.fw.ring_doorbell(RING);
    env.fw.wait_idle(400000, "after the reads across the page boundary");
    ends_at   = 0;
    starts_at = 0;
    foreach (ar_off[i]) begin
      if (ar_off[i] < PAGE_BYTES && ar_off[i] + ar_bytes[i] == PAGE_BYTES) ends_at = 1;
      if (ar_off[i] == PAGE_BYTES) starts_at = 1;
      if (ar_off[i] < PAGE_BYTES && ar_off[i] + ar_bytes[i] > PAGE_BYTES)
        idn_dv_log::error($sformatf(
                          "mut_ring_page_cross: fetch at ring offset %0d of %0d bytes crosses 4 KiB",
                          ar_off[i],
                          ar_bytes[i]
                          ));
    end
    if (!ends_at || !starts_at)
      idn_dv_log::error($sformatf(
                        "mut_ring_page_cross: no fetch ended and began at the page boundary (%0d %s)",
                        ar_off.size(),
                        "fetch bursts seen"
                        ));
  endtask
endclass
