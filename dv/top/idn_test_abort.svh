// idn_test_abort: abort by tag. (a) A read queued behind a slow read of the same die is
// aborted: it completes ABORTED and never reaches the die. (b) A full-page read is aborted
// while its data is coming out of the die: it completes exactly once, ABORTED or (if the
// abort came too late) SUCCESS with correct data. The die serves the next read.
class idn_test_abort extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "abort");
  endfunction

  virtual task body();
    idn_cmd slow;
    idn_cmd q;
    idn_cmd r;
    int unsigned d;
    int unsigned reads_before;
    d = 4 % NUM_DIES;
    env.preload_page(d, 80, 0, T_MIN);
    env.preload_page(d, 82, 0, T_MIN);
    env.dies[d].t_r = 15000;
    slow = env.new_read(d, 80, 0, full_mask(), T_MIN);
    env.fw.post(slow, 0);
    env.wait_cycles(1500);
    q = env.new_read(d, 82, 0, full_mask(), T_MIN);
    q.st_allowed.delete();
    env.fw.post(q, 1);
    q.st_allowed.delete();
    q.st_allowed.push_back(ST_ABORTED);
    q.check_masks   = 0;
    q.check_counts  = 0;
    q.check_retries = 0;
    env.wait_cycles(500);
    reads_before = env.dies[d].n_read;
    env.apb.write(REG_ABORT, q.tag);
    env.fw.wait_idle(200000, "after the queued abort");
    if (env.dies[d].n_read != reads_before)
      idn_dv_log::error("abort: the aborted queued read reached the die");
    env.dies[d].t_r = 300;
    // (b) abort mid data-out
    d = (d + 1) % NUM_DIES;
    env.preload_page(d, 84, 0, T_MIN);
    r = env.new_read(d, 84, 0, full_mask(), T_MIN);
    env.fw.post(r, 2);
    r.st_allowed.push_back(ST_ABORTED);
    begin
      int unsigned n;
      n = 0;
      while (env.dies[d].col < 3 * SLOT_BYTES && n < 100000) begin
        env.wait_cycles(1);
        n++;
      end
    end
    env.apb.write(REG_ABORT, r.tag);
    env.cov.sample_event(idn_coverage::EV_ABORT);
    env.fw.wait_idle(200000, "after the abort in data out");
    env.fw.post(env.new_read(d, 84, 0, full_mask(), T_MIN), 3);
  endtask
endclass
