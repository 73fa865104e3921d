// idn_test_status_fail: status failures and a stuck die. A program whose status reads FAIL
// completes PROGRAM_FAIL; an erase whose status reads FAIL completes ERASE_FAIL; a read on
// a die that never becomes ready completes TIMEOUT after the read time-out, the block
// resets the die (FFh), and the next read of that die succeeds.
class idn_test_status_fail extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "status_fail");
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.timeout_read  = 6000;
    env.fw.timeout_prog  = 20000;
    env.fw.timeout_erase = 20000;
  endfunction

  virtual task body();
    int unsigned dp;
    int unsigned de;
    int unsigned ds;
    int unsigned resets_before;
    dp = 1 % NUM_DIES;
    de = (DIES_PER_CH + 1) % NUM_DIES;
    ds = NUM_DIES - 2;
    env.inject_prog_fail(dp, idn_ref_model::row_of(60, 3));
    env.fw.post(env.new_program(dp, 60, 3, T_MIN), 0);
    env.inject_erase_fail(de, 62);
    env.fw.post(env.new_erase(de, 62), 1);
    env.preload_page(ds, 64, 0, T_MIN);
    env.inject_stuck(ds);
    resets_before = env.dies[ds].n_reset;
    env.fw.post(env.new_read(ds, 64, 0, full_mask(), T_MIN), 2);
    env.fw.wait_idle(400000, "after the failures");
    if (env.dies[ds].n_reset == resets_before)
      idn_dv_log::error($sformatf("status_fail: die %0d timed out but saw no reset", ds));
    env.cov.sample_event(idn_coverage::EV_TIMEOUT);
    env.fw.post(env.new_read(ds, 64, 0, full_mask(), T_MIN), 3);
    env.fw.post(env.new_program(dp, 60, 4, T_MIN), 3);
  endtask
endclass
