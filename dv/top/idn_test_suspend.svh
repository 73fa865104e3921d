// idn_test_suspend: a read that suspends a program. (a) A program with a long tPROG, then
// a read of another block on the same die: the read must complete before the program,
// the die must see the suspend and resume opcodes, both complete with SUCCESS and the
// programmed page is checked. (b) The same with the program time-out set to expire at the
// moment the read arrives: every command completes exactly once (the program may time out,
// the read may succeed or time out), delivered data is correct, and the die serves a
// read afterwards. (c) A read that suspends an erase.
class idn_test_suspend extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "suspend");
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.suspend_en = 1;
    env.set_suspend_opcodes(8'h61, 8'hD2);
    env.set_die_times(300, 30000, 40000);
    drain_cycles = 600000;
  endfunction

  virtual task body();
    idn_cmd p;
    idn_cmd r;
    int unsigned d;
    d = 3 % NUM_DIES;
    // (a)
    env.preload_page(d, 71, 0, T_MIN);
    p = env.new_program(d, 70, 0, T_MIN);
    env.fw.post(p, 0);
    env.wait_cycles(4000);
    r = env.new_read(d, 71, 0, full_mask(), T_MIN);
    env.fw.post(r, 1);
    env.fw.wait_idle(200000, "after the suspended program");
    if (r.done && p.done && r.completed_cycle > p.completed_cycle)
      idn_dv_log::error("suspend: the read completed after the program it should suspend");
    if (env.dies[d].n_suspend == 0 || env.dies[d].n_resume == 0)
      idn_dv_log::error($sformatf(
                        "suspend: die %0d saw %0d suspends and %0d resumes",
                        d,
                        env.dies[d].n_suspend,
                        env.dies[d].n_resume
                        ));
    else env.cov.sample_event(idn_coverage::EV_SUSPEND);
    // (b) time-out of the program when the read arrives.
    d = (d + DIES_PER_CH) % NUM_DIES;
    env.preload_page(d, 73, 0, T_MIN);
    p = env.new_program(d, 72, 0, T_MIN);
    p.expect_timeout_or_ok = 1;
    env.apb.write(REG_TIMEOUT_PROG, 3000);
    env.fw.post(p, 2);
    begin
      int unsigned n;
      n = 0;
      while (env.dies[d].arr_op != idn_nand_die::ARR_PROG && n < 100000) begin
        env.wait_cycles(1);
        n++;
      end
    end
    env.wait_cycles(2700);
    r = env.new_read(d, 73, 0, full_mask(), T_MIN);
    r.expect_timeout_or_ok = 1;
    env.fw.post(r, 3);
    env.fw.wait_idle(300000, "after the program time-out");
    env.apb.write(REG_TIMEOUT_PROG, env.fw.timeout_prog);
    env.cov.sample_event(idn_coverage::EV_TIMEOUT);
    env.preload_page(d, 75, 0, T_MIN);
    env.fw.post(env.new_read(d, 75, 0, full_mask(), T_MIN), 0);
    env.fw.wait_idle(200000, "after the read past the time-out");
    // (c) a read that suspends an erase.
    d = (d + 1) % NUM_DIES;
    env.preload_page(d, 77, 0, T_MIN);
    begin
      idn_cmd e;
      int unsigned susp_before;
      susp_before = env.dies[d].n_suspend;
      e = env.new_erase(d, 76);
      env.fw.post(e, 1);
      env.wait_cycles(3000);
      r = env.new_read(d, 77, 0, full_mask(), T_MIN);
      env.fw.post(r, 2);
      env.fw.wait_idle(200000, "after the suspended erase");
      if (r.done && e.done && r.completed_cycle > e.completed_cycle)
        idn_dv_log::error("suspend: the read completed after the erase it should suspend");
      if (env.dies[d].n_suspend == susp_before)
        idn_dv_log::error($sformatf("suspend: die %0d erase was not suspended", d));
    end
  endtask
endclass
