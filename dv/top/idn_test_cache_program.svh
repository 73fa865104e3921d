// idn_test_cache_program: sequential programs that the block should pipeline as cache
// programs. (a) Pages 0..P-1 of one block on one die, posted together: 80h-15h for every
// page but the last, 80h-10h for the last. (b) The same on both planes of a die: two-plane
// cache program (80h-11h, 80h-15h). tPROG is long and tCBSY short, so the data-in of page
// n+1 overlaps the array program of page n. The die model checks the ONFI rules (a
// command other than status, 80h or reset while a cache program runs in the array is an
// error); the scoreboard checks every programmed page on the die, and the pages are read
// back and compared. The test fails when a die saw no cache program, or no data-in that
// overlapped a running program.
class idn_test_cache_program extends idn_test_base;
  int unsigned pages;

  function new(idn_env env_i);
    super.new(env_i, "cache_program");
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(300, 4000, 1500);
    foreach (env.dies[i]) env.dies[i].t_cbsy = 40;
    pages = 5;
  endfunction

  virtual task body();
    int unsigned d1;
    int unsigned d2;
    d1 = 1 % NUM_DIES;
    d2 = (DIES_PER_CH + 1) % NUM_DIES;
    if (d2 == d1) d2 = (d1 + 1) % NUM_DIES;
    for (int unsigned p = 0; p < pages; p++) env.fw.post(env.new_program(d1, 20, p, T_MAX), 0, 0);
    for (int unsigned p = 0; p < pages; p++) begin
      env.fw.post(env.new_program(d2, 22, p, T_MIN), 1, 0);
      env.fw.post(env.new_program(d2, 23, p, T_MIN), 1, 0);
    end
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    env.fw.wait_idle(drain_cycles, "after the cache programs");
    expect_cache(d1);
    expect_cache(d2);
    if (env.dies[d2].n_prog_2plane == 0)
      idn_dv_log::error($sformatf("cache_program: die %0d saw no two-plane program", d2));
    for (int unsigned p = 0; p < pages; p++) begin
      env.fw.post(env.new_read(d1, 20, p, full_mask(), T_MAX), 2);
      env.fw.post(env.new_read(d2, 22, p, full_mask(), T_MIN), 3);
      env.fw.post(env.new_read(d2, 23, p, full_mask(), T_MIN), 3);
    end
  endtask

  function void expect_cache(int unsigned d);
    idn_dv_log::info($sformatf(
                     "cache_program: die %0d: %0d programs, %0d with 15h, %0d overlapped",
                     d,
                     env.dies[d].n_prog,
                     env.dies[d].n_prog_cache,
                     env.dies[d].n_prog_cache_overlap
                     ));
    if (env.dies[d].n_prog_cache == 0)
      idn_dv_log::error($sformatf("cache_program: die %0d saw no cache program (15h)", d));
    else if (env.dies[d].n_prog_cache_overlap == 0)
      idn_dv_log::error($sformatf(
                        "cache_program: die %0d: no data-in overlapped a running program", d));
  endfunction
endclass
