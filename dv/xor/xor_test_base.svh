// xor_test_base: flow of every XOR unit test (start the environment, reset the unit and
// wait for its accumulators to be cleared, run the body, wait for every expected response,
// check the end state: no stripe open, no rebuild busy, pulses matching the responses), a
// frame pool, and the helpers that build a stripe and rebuild one of its pages. The time
// from reset to init_done_o is checked against the specification's figure ("Latency and
// handshakes": S + R entries of page_sectors x XW cycles) with a margin of 16 cycles.
class xor_test_base;
  xor_env env;
  string name;
  bit frame_busy[NUM_FRAMES];
  int unsigned init_cycles;
  int unsigned n_stripes_done;
  int unsigned n_rebuilds_done;

  function new(xor_env env_i, string name_i);
    env  = env_i;
    name = name_i;
  endfunction

  virtual task body();
  endtask

  task run();
    env.start();
    reset_unit();
    body();
    env.wait_cycles(200);
    env.check_levels("at the end of the test");
    env.final_check();
    xor_log::info($sformatf(
                  {
                    "%s: %0d stripes, %0d rebuilds, %0d taps, %0d responses, %0d buffer reads",
                    " (at most %0d outstanding), %0d writes"
                  },
                  name,
                  n_stripes_done,
                  n_rebuilds_done,
                  env.n_taps,
                  env.n_rsp,
                  env.n_buf_reads,
                  env.max_reads_out_seen,
                  env.n_buf_writes
                  ));
  endtask

  // Reset, then init_done_o within its figure; no command is taken before it.
  task reset_unit();
    int unsigned n;
    int unsigned bound;
    bound = (NUM_STRIPES + NUM_REBUILDS) * PAGE_SECTORS * XW + 16;
    @(negedge env.vif.clk);
    env.vif.rst_n = 0;
    env.reset_state();
    foreach (frame_busy[i]) frame_busy[i] = 0;
    repeat (4) @(negedge env.vif.clk);
    env.vif.rst_n = 1;
    n = 0;
    while (env.vif.init_done !== 1'b1 && n < 4 * bound) begin
      @(posedge env.vif.clk);
      if (env.vif.cmd_ready === 1'b1 && env.vif.init_done !== 1'b1)
        xor_log::error("cmd_ready_o high before init_done_o after reset");
      n++;
    end
    init_cycles = n;
    if (env.vif.init_done !== 1'b1) xor_log::error("init_done_o never rose after reset");
    else if (n > bound)
      xor_log::error($sformatf(
                     "init_done_o %0d cycles after reset, the figure is %0d", n, bound - 16));
    xor_log::info($sformatf("%s: init_done_o %0d cycles after reset", name, n));
    env.check_levels("after reset");
  endtask

  task alloc_frame(output int unsigned f);
    forever begin
      int unsigned start;
      start = $urandom % NUM_FRAMES;
      for (int unsigned i = 0; i < NUM_FRAMES; i++) begin
        if (!frame_busy[(start+i)%NUM_FRAMES]) begin
          f = (start + i) % NUM_FRAMES;
          frame_busy[f] = 1;
          return;
        end
      end
      @(posedge env.vif.clk);
    end
  endtask

  function void free_frame(int unsigned f);
    frame_busy[f] = 0;
  endfunction

  // Distinct random dies: the first n are data dies, the last the parity die.
  function void pick_dies(int unsigned n, ref int unsigned dies[$]);
    int unsigned all[$];
    for (int unsigned d = 0; d < NUM_DIES; d++) all.push_back(d);
    all.shuffle();
    dies.delete();
    for (int unsigned i = 0; i <= n; i++) dies.push_back(all[i]);
  endfunction

  // One stripe of n data pages on stripe id s: pages added in batches of at most batch
  // frames, their taps interleaved (with a page outside the stripe tapped alongside when
  // other is set), ended in random order; the close sent at a random point (before the
  // first page, or after the last one ended). The parity read-out is checked word by word
  // against the model, and its image against the XOR of the pages the bench built.
  // Returns the data pages and the parity page (with its die).
  task run_stripe(int unsigned s, int unsigned n, int unsigned batch, bit other,
                  output xor_page pages[$], output xor_page par);
    int unsigned dies[$];
    int unsigned close_id;
    int unsigned f;
    int unsigned lat;
    bit close_early;
    pick_dies(n, dies);
    close_early = (($urandom % 2) == 1);
    if (close_early) env.close(s, dies[n], n, close_id);
    pages.delete();
    for (int unsigned i = 0; i < n; i += batch) begin
      xor_page bp[$];
      xor_page tapped[$];
      for (int unsigned j = i; j < i + batch && j < n; j++) begin
        xor_page p;
        xor_cause_e cause;
        p = new(dies[j], (($urandom % 2) == 1));
        alloc_frame(p.frame);
        env.add(s, p.die, p.frame, cause);
        if (cause != XE_NONE)
          xor_log::error($sformatf(
                         "%s: stripe %0d page of die %0d refused (%s)", name, s, p.die, cause.name()
                         ));
        bp.push_back(p);
        pages.push_back(p);
      end
      tapped = bp;
      if (other) begin
        xor_page o;
        o = new(dies[n], (($urandom % 2) == 1));
        alloc_frame(o.frame);
        tapped.push_back(o);
      end
      env.queue_taps(tapped);
      env.drain_taps();
      if (other) free_frame(tapped[$].frame);
      bp.shuffle();
      foreach (bp[k]) begin
        env.add_end(s, bp[k].frame, 1);
        free_frame(bp[k].frame);
      end
    end
    if (!close_early) env.close(s, dies[n], n, close_id);
    env.wait_resolved(close_id, 20000, $sformatf("XCMD_CLOSE of stripe %0d", s));
    alloc_frame(f);
    env.parity(s, f, lat);
    par = xor_page::xor_of(pages, dies[n]);
    par.frame = f;
    for (int unsigned k = 0; k < n_sectors; k++) begin
      for (int unsigned w = 0; w < n_xw; w++) begin
        if (env.mem[xor_env::key(slot_of(f, k), w)] !== par.img[k][w]) begin
          xor_log::error(
              $sformatf(
              "%s: stripe %0d parity sector %0d word %0d is not the XOR of its pages", name, s, k, w
              ));
          break;
        end
      end
    end
    free_frame(f);
    n_stripes_done++;
    xor_log::info($sformatf(
                  "%s: stripe %0d: %0d data pages, parity read out in %0d cycles", name, s, n, lat
                  ));
  endtask
endclass
