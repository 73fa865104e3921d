// idn_test_late_abort: late aborts (interface contract, "Late aborts"). Late case, for a
// read, a program and an erase: the firmware stops consuming completions; the command
// completes and its completion is visible in the ring; an abort of its tag is written; then
// the firmware consumes the completion (the command's own status, no abort_late) and posts
// a new descriptor with the same tag, which must run normally (its read data, programmed
// page or status as the reference model predicts, never ABORTED); REG_STAT_ABORT_LATE
// grows by one for each late abort and REG_STAT_ABORT_MISS not at all. Held case: an
// abort written after the doorbell while every read address is refused (before the fetch)
// is held for the tag: the command completes ABORTED with nothing run on its die, the
// abort counters do not move, and the tag's next descriptor runs normally.
class idn_test_late_abort extends idn_test_recov_base;
  function new(idn_env env_i);
    super.new(env_i, "late_abort");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_late_abort t;
    t = new(env_i);
    return t;
  endfunction

  // The command takes a tag now (the firmware knows it before posting).
  local task take_tag(idn_cmd c);
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
  endtask

  local task reuse_tag(idn_cmd c, int unsigned tag);
    c.tag = tag;
    c.auto_tag = 0;
    env.fw.tag_used[tag] = 1;
  endtask

  // Waits until the completion slot the firmware reads next holds an entry of this lap
  // (the reaper is stopped); returns its tag.
  local task wait_cpl_visible(int unsigned bound, output bit seen, output int unsigned tag);
    cpl_t cp;
    longint unsigned a;
    int unsigned n;
    n = 0;
    seen = 0;
    a = idn_fw_driver::CPL_BASE + CPL_BYTES * env.fw.cpl_head;
    while (n < bound) begin
      for (int unsigned k = 0; k < CPL_BYTES; k++) cp[8*k+:8] = env.mem.read8(a + k);
      if (cp.phase == env.fw.cpl_phase) begin
        seen = 1;
        tag  = cp.tag;
        return;
      end
      env.wait_cycles(16);
      n += 16;
    end
  endtask

  local task late_round(idn_cmd c, idn_cmd next, int unsigned ring, string what);
    logic [31:0] late0;
    logic [31:0] miss0;
    bit seen;
    int unsigned tag;
    env.fw.wait_idle(400000, {what, ": before"});
    read_reg(REG_STAT_ABORT_LATE, late0);
    read_reg(REG_STAT_ABORT_MISS, miss0);
    env.fw.reaper_on = 0;
    take_tag(c);
    env.fw.post(c, ring);
    wait_cpl_visible(400000, seen, tag);
    if (!seen) idn_dv_log::error($sformatf("late_abort: %s: no completion written", what));
    else if (tag != c.tag)
      idn_dv_log::error($sformatf("late_abort: %s: completion of tag %0d, not %0d", what, tag, c.tag
                        ));
    // The completion is in the ring, not consumed: the abort is late.
    env.wait_cycles(50);
    env.apb.write(REG_ABORT, c.tag);
    env.cov.sample_event(idn_coverage::EV_ABORT);
    env.model.abort_late_written(c.tag);
    env.wait_cycles(500);
    env.fw.reaper_on = 1;
    env.fw.wait_cmd(c, 100000);
    env.fw.tag_used.delete(c.tag);
    if (c.done && c.cpl.abort_late !== 1'b0)
      idn_dv_log::error($sformatf("late_abort: %s: abort_late set on the completed command", what));
    check_count(REG_STAT_ABORT_LATE, late0, 1, "REG_STAT_ABORT_LATE", what);
    check_count(REG_STAT_ABORT_MISS, miss0, 0, "REG_STAT_ABORT_MISS", what);
    // The tag's next descriptor runs normally.
    reuse_tag(next, c.tag);
    env.fw.post(next, (ring + 1) % 4);
    env.fw.wait_cmd(next, 400000);
    env.fw.tag_used.delete(next.tag);
    if (next.done && next.cpl.status == ST_ABORTED)
      idn_dv_log::error($sformatf(
                        "late_abort: %s: the tag's next descriptor completed ABORTED", what));
    check_count(REG_STAT_ABORT_LATE, late0, 1, "REG_STAT_ABORT_LATE", {what, ", after reuse"});
  endtask

  local task held_round(idn_cmd c, idn_cmd next, int unsigned ring, string what);
    logic [31:0] late0;
    logic [31:0] miss0;
    env.fw.wait_idle(400000, {what, ": before"});
    read_reg(REG_STAT_ABORT_LATE, late0);
    read_reg(REG_STAT_ABORT_MISS, miss0);
    take_tag(c);
    env.model.abort_not_in_flight(c.tag);
    env.axi.ar_stall = 1;
    env.fw.post(c, ring);
    env.apb.write(REG_ABORT, c.tag);
    env.cov.sample_event(idn_coverage::EV_ABORT);
    env.wait_cycles(300);
    env.axi.ar_stall = 0;
    env.fw.wait_cmd(c, 200000);
    env.fw.tag_used.delete(c.tag);
    if (c.done && c.cpl.abort_late !== 1'b0)
      idn_dv_log::error($sformatf("late_abort: %s: abort_late set", what));
    check_count(REG_STAT_ABORT_LATE, late0, 0, "REG_STAT_ABORT_LATE", what);
    check_count(REG_STAT_ABORT_MISS, miss0, 0, "REG_STAT_ABORT_MISS", what);
    reuse_tag(next, c.tag);
    env.fw.post(next, (ring + 2) % 4);
    env.fw.wait_cmd(next, 400000);
    env.fw.tag_used.delete(next.tag);
  endtask

  virtual task body();
    int unsigned d;
    int unsigned b;
    idn_cmd c;
    idn_cmd n;
    env.sb.check_no_die_op = 1;
    env.sb.check_op_count  = 1;
    for (int unsigned k = 0; k < 3; k++) begin
      d = (k * DIES_PER_CH + k) % NUM_DIES;
      b = 400 + 8 * k;
      env.preload_page(d, b, 0, T_MIN);
      env.preload_page(d, b + 4, 0, T_MAX);
      case (k)
        0: c = env.new_read(d, b, 0, full_mask(), T_MIN);
        1: c = env.new_program(d, b, 1, T_MIN);
        default: c = env.new_erase(d, b + 2);
      endcase
      n = env.new_read(d, b + 4, 0, full_mask(), T_MAX);
      late_round(c, n, k, $sformatf(
                 "late abort of a completed %s", k == 0 ? "read" : k == 1 ? "program" : "erase"));
    end
    for (int unsigned k = 0; k < 3; k++) begin
      d = (k + 1) % NUM_DIES;
      b = 440 + 8 * k;
      env.preload_page(d, b, 0, T_MIN);
      env.preload_page(d, b + 4, 0, T_MIN);
      case (k)
        0: c = env.new_read(d, b, 0, full_mask(), T_MIN);
        1: c = env.new_program(d, b, 1, T_MIN);
        default: c = env.new_erase(d, b + 2);
      endcase
      n = env.new_read(d, b + 4, 0, full_mask(), T_MIN);
      held_round(
          c, n, k, $sformatf(
          "abort held before the fetch of a %s", k == 0 ? "read" : k == 1 ? "program" : "erase"));
    end
    // The programmed pages read back; the erased blocks read ERASED.
    for (int unsigned k = 0; k < 3; k++) begin
      d = (k * DIES_PER_CH + k) % NUM_DIES;
      if (k == 1) env.fw.post(env.new_read(d, 408, 1, full_mask(), T_MIN), 0);
      if (k == 2) env.fw.post(env.new_read(d, 418, 0, full_mask(), T_MIN), 1);
    end
    if (env.model.abort_pending.size() != 0)
      idn_dv_log::error("late_abort: the test left an abort pending");
  endtask
endclass
