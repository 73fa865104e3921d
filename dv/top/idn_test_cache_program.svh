// idn_test_cache_program: sequential programs that the block should pipeline as cache
// programs. (a) Pages 0..P-1 of one block on one die, posted together: 80h-15h for every
// page but the last, 80h-10h for the last. (b) The same on both planes of a die: two-plane
// cache program (80h-11h, 80h-15h). (c) A one-plane chain on a plane-1 block with a status
// FAIL injected on its second page; (d) a two-plane chain with FAIL on plane 0 of its
// third page and on plane 1 of its fourth. tPROG is long and tCBSY short, so the data-in
// of page n+1 overlaps the array program of page n. Each program of a chain ends with its
// own completion (the cache-operation contract): PROGRAM_FAIL with plane_fail for the
// failed page only, SUCCESS for the others (the model, plane_fail checked). The die model
// checks the ONFI rules (a command other than status, 80h or reset while a cache program
// runs in the array is an error, 15h ready again after tCBSY, 10h waits for the array);
// the scoreboard checks every programmed page on the die, and the pages that passed are
// read back and compared. The test fails when a die saw no cache program, no data-in that
// overlapped a running program, no 10h that ended a chain, or (b), (d) no two-plane
// program, or a die's chain is still open (last confirm 15h) at the end.
class idn_test_cache_program extends idn_test_base;
  int unsigned pages;

  function new(idn_env env_i);
    super.new(env_i, "cache_program");
  endfunction

  virtual function void setup();
    super.setup();
    // tPROG above the data-in of a two-plane pair at t_max (about 9,300 cycles in
    // datacenter), so the next page's data-in can overlap the array program.
    env.set_die_times(300, 12000, 1500);
    foreach (env.dies[i]) env.dies[i].t_cbsy = 40;
    env.sb.check_plane_fail = 1;
    pages = 5;
  endfunction

  virtual task body();
    int unsigned d1;
    int unsigned d2;
    int unsigned d3;
    int unsigned d4;
    d1 = 1 % NUM_DIES;
    d2 = (DIES_PER_CH + 1) % NUM_DIES;
    if (d2 == d1) d2 = (d1 + 1) % NUM_DIES;
    d3 = 0;
    d4 = 2 % NUM_DIES;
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
    env.fw.wait_idle(drain_cycles, "after the read-back");
    // (c) and (d): status failures inside cache chains, on either plane.
    env.inject_prog_fail(d3, idn_ref_model::row_of(25, 1));
    env.inject_prog_fail(d4, idn_ref_model::row_of(26, 2));
    env.inject_prog_fail(d4, idn_ref_model::row_of(27, 3));
    for (int unsigned p = 0; p < pages; p++) env.fw.post(env.new_program(d3, 25, p, T_MIN), 0, 0);
    for (int unsigned p = 0; p < pages; p++) begin
      env.fw.post(env.new_program(d4, 26, p, T_MAX), 1, 0);
      env.fw.post(env.new_program(d4, 27, p, T_MAX), 1, 0);
    end
    for (int unsigned r = 0; r < 2; r++) env.fw.ring_doorbell(r);
    env.fw.wait_idle(drain_cycles, "after the cache programs with status failures");
    expect_cache(d3);
    expect_cache(d4);
    if (env.dies[d4].n_prog_2plane == 0)
      idn_dv_log::error($sformatf("cache_program: die %0d saw no two-plane program", d4));
    for (int unsigned p = 0; p < pages; p++) begin
      if (p != 1) env.fw.post(env.new_read(d3, 25, p, full_mask(), T_MIN), 2);
      if (p != 2) env.fw.post(env.new_read(d4, 26, p, full_mask(), T_MAX), 3);
      if (p != 3) env.fw.post(env.new_read(d4, 27, p, full_mask(), T_MAX), 3);
    end
  endtask

  function void expect_cache(int unsigned d);
    idn_dv_log::info($sformatf(
                     {
                       "cache_program: die %0d: %0d programs, %0d with 15h, %0d overlapped, ",
                       "%0d chains ended by 10h"
                     },
                     d,
                     env.dies[d].n_prog,
                     env.dies[d].n_prog_cache,
                     env.dies[d].n_prog_cache_overlap,
                     env.dies[d].n_prog_cache_end
                     ));
    if (env.dies[d].n_prog_cache == 0)
      idn_dv_log::error($sformatf("cache_program: die %0d saw no cache program (15h)", d));
    else if (env.dies[d].n_prog_cache_overlap == 0)
      idn_dv_log::error($sformatf(
                        "cache_program: die %0d: no data-in overlapped a running program", d));
    else if (env.dies[d].n_prog_cache_end == 0)
      idn_dv_log::error($sformatf("cache_program: die %0d: no chain ended with 10h", d));
    if (env.dies[d].prog_chain_open)
      idn_dv_log::error($sformatf(
                        "cache_program: die %0d: a chain is still open (last confirm 15h)", d));
  endfunction
endclass
