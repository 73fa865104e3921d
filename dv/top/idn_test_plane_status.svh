// idn_test_plane_status: per-plane status after two-plane programs and erases. Programs of
// both planes of one page are posted together so the block merges them; FAIL is injected
// on plane 0 only, plane 1 only and both planes; two-plane erases fail on plane 1 only and
// plane 0 only; a one-plane program fails alone. Each command must complete with its own
// plane's result (PROGRAM_FAIL or ERASE_FAIL for a failed plane, SUCCESS for a passed one,
// with its page checked on the die) and cpl_t.plane_fail as the interface contract says
// (the failed planes of a two-plane operation, bit 0 of a one-plane one). The block must
// read status enhanced (78h) after the two-plane operations; the passed planes' pages are
// read back. Fails when the block did not merge a pair (the per-plane result could not be
// observed) or sent no 78h.
class idn_test_plane_status extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "plane_status");
  endfunction

  virtual function void setup();
    super.setup();
    env.sb.check_plane_fail = 1;
    env.set_die_times(300, 1200, 1500);
  endfunction

  task post_pair(int unsigned d, int unsigned blk, int unsigned pg, bit fail0, bit fail1,
                 int unsigned ring);
    if (fail0) env.inject_prog_fail(d, idn_ref_model::row_of(blk, pg));
    if (fail1) env.inject_prog_fail(d, idn_ref_model::row_of(blk + 1, pg));
    env.fw.post(env.new_program(d, blk, pg, T_MIN), ring, 0);
    env.fw.post(env.new_program(d, blk + 1, pg, T_MIN), ring, 1);
  endtask

  task post_erase_pair(int unsigned d, int unsigned blk, bit fail0, bit fail1, int unsigned ring);
    if (fail0) env.inject_erase_fail(d, blk);
    if (fail1) env.inject_erase_fail(d, blk + 1);
    env.fw.post(env.new_erase(d, blk), ring, 0);
    env.fw.post(env.new_erase(d, blk + 1), ring, 1);
  endtask

  function void expect_two_plane(int unsigned d, bit erase, int unsigned blk, int unsigned pg);
    idn_nand_die::op_rec_t r;
    bit found;
    string what;
    what  = erase ? "erase" : "program";
    found = 0;
    if (!erase && env.dies[d].prog_log.exists(idn_ref_model::row_of(blk, pg))) begin
      r = env.dies[d].prog_log[idn_ref_model::row_of(blk, pg)];
      found = 1;
    end
    if (erase && env.dies[d].erase_log.exists(blk)) begin
      r = env.dies[d].erase_log[blk];
      found = 1;
    end
    if (!found || r.planes != 2)
      idn_dv_log::error($sformatf(
                        "plane_status: die %0d block %0d page %0d %s not run as a two-plane %s",
                        d,
                        blk,
                        pg,
                        what,
                        "operation"
                        ));
  endfunction

  virtual task body();
    int unsigned d;
    int unsigned de;
    int unsigned checked_before;
    d = 1 % NUM_DIES;
    de = (DIES_PER_CH + 1) % NUM_DIES;
    checked_before = env.sb.n_plane_fail_checked;
    post_pair(d, 30, 0, 1, 0, 0);
    env.fw.wait_idle(100000, "after the plane 0 failure");
    post_pair(d, 30, 1, 0, 1, 1);
    env.fw.wait_idle(100000, "after the plane 1 failure");
    post_pair(d, 30, 2, 1, 1, 2);
    env.fw.wait_idle(100000, "after the two-plane failure");
    post_erase_pair(de, 32, 0, 1, 3);
    env.fw.wait_idle(100000, "after the plane 1 erase failure");
    post_erase_pair(de, 34, 1, 0, 0);
    env.fw.wait_idle(100000, "after the plane 0 erase failure");
    env.inject_prog_fail(d, idn_ref_model::row_of(36, 0));
    env.fw.post(env.new_program(d, 36, 0, T_MIN), 1);
    env.fw.wait_idle(100000, "after the one-plane failure");
    expect_two_plane(d, 0, 30, 0);
    expect_two_plane(d, 0, 30, 1);
    expect_two_plane(d, 0, 30, 2);
    expect_two_plane(de, 1, 32, 0);
    expect_two_plane(de, 1, 34, 0);
    if (env.dies[d].n_status_enh == 0 || env.dies[de].n_status_enh == 0)
      idn_dv_log::error($sformatf(
                        "plane_status: read status enhanced seen %0d times on die %0d, %0d on %0d",
                        env.dies[d].n_status_enh,
                        d,
                        env.dies[de].n_status_enh,
                        de
                        ));
    if (env.sb.n_plane_fail_checked - checked_before < 11)
      idn_dv_log::error($sformatf(
                        "plane_status: plane_fail checked on %0d of 11 completions",
                        env.sb.n_plane_fail_checked - checked_before
                        ));
    // The passed planes were written: read them back.
    env.fw.post(env.new_read(d, 31, 0, full_mask(), T_MIN), 2);
    env.fw.post(env.new_read(d, 30, 1, full_mask(), T_MIN), 3);
  endtask
endclass
