// idn_test_hol: head-of-line blocking. One die (die 0) gets more programs than its queue
// holds (twice the die queue depth, tPROG 12,000 cycles), so its queue stays full and
// further programs wait in the front end. Reads to every other die are then posted one at
// a time per die; each must complete within twice the read latency measured on the idle
// block plus a margin (one program data-in of the page, for dies on die 0's channel), long
// before die 0's programs drain. Fails when a read waits behind the programs.
class idn_test_hol extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "hol");
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(300, 12000, 1500);
    env.max_cycles = 1500000;
    drain_cycles   = 1000000;
  endfunction

  task timed_read(int unsigned d, int unsigned pg, output longint unsigned took);
    idn_cmd r;
    longint unsigned t0;
    r  = env.new_read(d, 71, pg, full_mask(), T_MIN);
    t0 = env.cycle;
    env.fw.post(r, 1 + d % 3);
    env.fw.wait_cmd(r, 400000);
    took = env.cycle - t0;
  endtask

  virtual task body();
    longint unsigned base;
    longint unsigned took;
    longint unsigned worst;
    int unsigned nprog;
    int unsigned page_din;
    idn_cmd progs[$];
    for (int unsigned d = 1; d < NUM_DIES; d++)
      for (int unsigned pg = 0; pg < 3; pg++) env.preload_page(d, 71, pg, T_MIN);
    timed_read(1 % NUM_DIES, 0, base);
    idn_dv_log::info($sformatf("hol: read latency on the idle block %0d cycles", base));
    nprog = 2 * CFG.die_queue_depth;
    if (nprog > NUM_TAGS - 4) nprog = NUM_TAGS - 4;
    for (int unsigned i = 0; i < nprog; i++) begin
      idn_cmd p;
      p = env.new_program(0, 70 + 2 * (i % 2), i / 2, T_MIN);
      progs.push_back(p);
      env.fw.post(p, 0);
    end
    env.wait_cycles(2000);
    page_din = PAGE_BYTES / BEATS + 2000;
    worst = 0;
    for (int unsigned round = 0; round < ((NUM_DIES > 8) ? 1 : 2); round++) begin
      for (int unsigned d = 1; d < NUM_DIES; d++) begin
        longint unsigned limit;
        timed_read(d, 1 + round, took);
        limit = 2 * base + 500 + ((d / DIES_PER_CH == 0) ? page_din : 0);
        if (took > worst) worst = took;
        if (took > limit)
          idn_dv_log::error($sformatf(
                            "hol: read of die %0d took %0d cycles behind die 0's programs, %s",
                            d,
                            took,
                            $sformatf(
                                "limit %0d", limit
                            )
                            ));
      end
    end
    begin
      int unsigned left;
      left = 0;
      foreach (progs[i]) if (!progs[i].done) left++;
      idn_dv_log::info(
          $sformatf(
          "hol: slowest read %0d cycles, %0d of %0d programs still pending", worst, left, nprog));
      if (left == 0)
        idn_dv_log::error("hol: die 0's programs drained before the reads: no blocking tested");
    end
  endtask
endclass
