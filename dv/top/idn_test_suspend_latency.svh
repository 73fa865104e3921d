// idn_test_suspend_latency: suspend decided by status (interface contract, "Suspend decided
// by status"). The die model's suspend latency (t_susp_lat, a few hundred cycles drawn
// from the seed) lets a program go on in the array after the suspend command. The cycles
// from posting a read to the suspend command reaching a die that programs are measured
// first; then, for each round, a read of another block of the same die is posted so that
// the suspend arrives inside the last part of tPROG, shorter than the latency: the program
// ends during the suspend latency and the die reads ready with ARDY high and the
// program's own result, not suspended. Rounds alternate a program that passes and one
// with an injected status FAIL. The program must complete with its own status
// (PROGRAM_FAIL kept, else SUCCESS with its page on the die), the read SUCCESS with exact
// data, no resume may reach a die with nothing suspended (the die model's rule error),
// the die is not left suspended, and it took as many resumes as real suspends. The test
// fails unless the window was hit at least once with a passing and once with a failing
// program (n_suspend_late).
class idn_test_suspend_latency extends idn_test_recov_base;
  int unsigned rounds = 8;
  int unsigned lat;

  function new(idn_env env_i);
    super.new(env_i, "suspend_latency");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_suspend_latency t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.suspend_en = 1;
    env.set_suspend_opcodes(8'h61, 8'hD2);
    env.set_die_times(300, 6000, 8000);
    lat = 200 + $urandom % 200;
    foreach (env.dies[i]) env.dies[i].t_susp_lat = lat;
    env.max_cycles = 3000000;
    void'($value$plusargs("SUSP_LAT_ROUNDS=%d", rounds));
  endfunction

  // Index of the first command opc in die d's log from index from on, -1 if none.
  function int find_cmd(int unsigned d, byte unsigned opc, int unsigned from);
    for (int unsigned i = from; i < env.dies[d].cmd_log.size(); i++)
    if (env.dies[d].cmd_log[i].opc == opc) return int'(i);
    return -1;
  endfunction

  // Cycles from posting a read to its suspend reaching a die that programs (tPROG long).
  task measure(int unsigned d, output int unsigned cycles);
    idn_cmd p;
    int unsigned from;
    int k;
    longint unsigned t0;
    env.preload_page(d, 61, 0, T_MIN);
    p = env.new_program(d, 60, 0, T_MIN);
    env.fw.post(p, 1);
    wait_die_op(d, idn_nand_die::ARR_PROG, 200000, "measurement");
    from = env.dies[d].cmd_log.size();
    t0   = env.cycle;
    env.fw.post(env.new_read(d, 61, 0, full_mask(), T_MIN), 2);
    k = -1;
    while (k < 0 && env.cycle - t0 < 100000) begin
      env.wait_cycles(1);
      k = find_cmd(d, 8'h61, from);
    end
    cycles = int'(env.cycle - t0);
    if (k < 0) idn_dv_log::error("suspend_latency: the measurement read sent no suspend");
    env.fw.wait_idle(200000, "after the measurement");
  endtask

  function void check_own_status(idn_cmd p, int unsigned d, int unsigned i);
    int unsigned row;
    bit failed;
    row = idn_ref_model::row_of(p.block, p.page);
    if (!p.done) return;
    if (!env.dies[d].prog_log.exists(row)) begin
      idn_dv_log::error($sformatf("suspend_latency: round %0d: %s ran no program", i, p.describe()
                        ));
      return;
    end
    failed = env.dies[d].prog_log[row].fail_mask[0] | env.dies[d].prog_log[row].fail_mask[1];
    if ((p.cpl.status == ST_PROGRAM_FAIL) != failed ||
        !(p.cpl.status inside {ST_SUCCESS, ST_PROGRAM_FAIL}))
      idn_dv_log::error($sformatf(
                        "suspend_latency: round %0d: %s completed %h, the die's program %s",
                        i,
                        p.describe(),
                        p.cpl.status,
                        failed ? "failed" : "passed"
                        ));
  endfunction

  virtual task body();
    int unsigned d;
    int unsigned to_suspend;
    int unsigned hit_pass;
    int unsigned hit_fail;
    d = 3 % NUM_DIES;
    measure(d, to_suspend);
    idn_dv_log::info($sformatf(
                     "suspend_latency: die %0d: latency %0d, %s %0d cycles after its post",
                     d,
                     lat,
                     "a read's suspend arrives",
                     to_suspend
                     ));
    for (int unsigned i = 0; i < rounds; i++) begin
      idn_cmd p;
      idn_cmd r;
      int unsigned late0;
      bit fail;
      longint at;
      fail  = (i % 2 == 1);
      late0 = env.dies[d].n_suspend_late;
      env.preload_page(d, 63, i % CFG.pages_per_block, T_MIN);
      if (fail) env.inject_prog_fail(d, idn_ref_model::row_of(62, i));
      p = env.new_program(d, 62, i, T_MIN);
      env.fw.post(p, 1);
      wait_die_op(d, idn_nand_die::ARR_PROG, 200000, $sformatf("round %0d", i));
      // The suspend lands from lat/4 to 3*lat/4 before the end of tPROG.
      at = longint'(env.dies[d].arr_until) - longint'(lat / 4 + (lat / 2) * i / rounds) -
          longint'(to_suspend);
      while (longint'(env.dies[d].now) < at) env.wait_cycles(1);
      r = env.new_read(d, 63, i % CFG.pages_per_block, full_mask(), T_MIN);
      env.fw.post(r, 2);
      env.fw.wait_idle(200000, $sformatf("after round %0d", i));
      check_own_status(p, d, i);
      if (env.dies[d].n_suspend_late != late0) begin
        if (fail) hit_fail++;
        else hit_pass++;
      end
      if (env.dies[d].suspended)
        idn_dv_log::error($sformatf("suspend_latency: round %0d: die %0d left suspended", i, d));
    end
    if (env.dies[d].n_resume != env.dies[d].n_suspend)
      idn_dv_log::error($sformatf(
                        "suspend_latency: die %0d took %0d suspends and %0d resumes",
                        d,
                        env.dies[d].n_suspend,
                        env.dies[d].n_resume
                        ));
    idn_dv_log::info($sformatf(
                     "suspend_latency: %0d rounds: %0d passing, %0d failing %s, %0d suspends",
                     rounds,
                     hit_pass,
                     hit_fail,
                     "programs ended in the latency",
                     env.dies[d].n_suspend
                     ));
    if (hit_pass == 0 || hit_fail == 0)
      idn_dv_log::error($sformatf(
                        "suspend_latency: the suspend latency window was not reached (%0d/%0d)",
                        hit_pass,
                        hit_fail
                        ));
  endtask
endclass
