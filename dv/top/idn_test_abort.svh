// idn_test_abort: abort by tag (faults and recovery chapter, "Abort by tag"). (a) A read
// queued behind a slow read of the same die is aborted: it completes ABORTED without
// abort_late and never reaches the die. (b) A full-page read is aborted while its data is
// coming out of the die: the die executed it, so it completes exactly once with its NAND
// result (SUCCESS, correct data) and abort_late. (c) A read aborted while its die is busy
// in the array read, (d) a program aborted during its array program and (e) an erase
// aborted during its block erase complete the same way: SUCCESS with abort_late (a read's
// data delivered, the program's page checked on the die and read back). The die serves the
// next read.
class idn_test_abort extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "abort");
  endfunction

  // Waits (bounded) until die d runs array operation op.
  local task wait_array(int unsigned d, idn_nand_die::arr_op_e op, string what);
    int unsigned n;
    n = 0;
    while (env.dies[d].arr_op != op && n < 100000) begin
      env.wait_cycles(1);
      n++;
    end
    if (env.dies[d].arr_op != op)
      idn_dv_log::error($sformatf("abort: die %0d never started the %s", d, what));
  endtask

  local task abort_tag(idn_cmd c);
    c.abort_asked = 1;
    env.apb.write(REG_ABORT, c.tag);
    env.cov.sample_event(idn_coverage::EV_ABORT);
  endtask

  // A command the die executed: its NAND result (the model's), flagged abort_late.
  local function void check_late(idn_cmd c, string what);
    if (!c.done) begin
      idn_dv_log::error($sformatf("abort: %s: %s never completed", what, c.describe()));
      return;
    end
    if (c.cpl.status != ST_SUCCESS)
      idn_dv_log::error($sformatf(
                        "abort: %s: status %h, want the NAND result SUCCESS", what, c.cpl.status));
    if (c.cpl.abort_late !== 1'b1)
      idn_dv_log::error(
          $sformatf(
          "abort: %s: abort_late %b, want 1 (the die executed the command)", what, c.cpl.abort_late
          ));
  endfunction

  virtual task body();
    idn_cmd slow;
    idn_cmd q;
    idn_cmd r;
    idn_cmd p;
    idn_cmd e;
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
    abort_tag(q);
    env.fw.wait_idle(200000, "after the queued abort");
    if (env.dies[d].n_read != reads_before)
      idn_dv_log::error("abort: the aborted queued read reached the die");
    if (q.done && q.cpl.abort_late !== 1'b0)
      idn_dv_log::error("abort: the queued read completed ABORTED with abort_late");
    if (slow.done && slow.cpl.abort_late !== 1'b0)
      idn_dv_log::error("abort: abort_late on the read that was not aborted");
    env.dies[d].t_r = 300;
    // (b) abort mid data-out
    d = (d + 1) % NUM_DIES;
    env.preload_page(d, 84, 0, T_MIN);
    r = env.new_read(d, 84, 0, full_mask(), T_MIN);
    env.fw.post(r, 2);
    begin
      int unsigned n;
      n = 0;
      while (env.dies[d].col < sector_col(
          3, T_MIN
      ) && n < 100000) begin
        env.wait_cycles(1);
        n++;
      end
    end
    if (r.done) idn_dv_log::error("abort: the read completed before its data-out was aborted");
    abort_tag(r);
    env.fw.wait_idle(200000, "after the abort in data out");
    check_late(r, "read aborted mid data-out");
    // (c) abort while the die reads the array
    env.preload_page(d, 86, 0, T_MIN);
    env.dies[d].t_r = 3000;
    r = env.new_read(d, 86, 0, full_mask(), T_MIN);
    env.fw.post(r, 3);
    wait_array(d, idn_nand_die::ARR_READ, "array read");
    env.wait_cycles(500);
    abort_tag(r);
    env.fw.wait_idle(200000, "after the abort in the array read");
    check_late(r, "read aborted while the die is busy");
    env.dies[d].t_r = 300;
    // (d) abort during the array program
    env.dies[d].t_prog = 4000;
    p = env.new_program(d, 88, 0, T_MIN);
    env.fw.post(p, 0);
    wait_array(d, idn_nand_die::ARR_PROG, "array program");
    env.wait_cycles(500);
    abort_tag(p);
    env.fw.wait_idle(200000, "after the abort in the array program");
    check_late(p, "program aborted during its array program");
    env.dies[d].t_prog = 800;
    // (e) abort during the block erase
    env.dies[d].t_bers = 4000;
    e = env.new_erase(d, 90);
    env.fw.post(e, 1);
    wait_array(d, idn_nand_die::ARR_ERASE, "block erase");
    env.wait_cycles(500);
    abort_tag(e);
    env.fw.wait_idle(200000, "after the abort in the block erase");
    check_late(e, "erase aborted during its block erase");
    env.dies[d].t_bers = 1500;
    env.fw.post(env.new_read(d, 84, 0, full_mask(), T_MIN), 2);
    // The programmed page reads back as the program wrote it.
    env.fw.post(env.new_read(d, 88, 0, full_mask(), T_MIN), 3);
  endtask
endclass
