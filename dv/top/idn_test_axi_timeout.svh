// idn_test_axi_timeout: the DMA's AXI response time-out (interface contract, "AXI response
// time-out"), with REG_TIMEOUT_AXI at 2,000 core cycles. The AXI memory model withholds
// the response of one chosen transaction per case and gives it late (LATE host cycles,
// well past the time-out) or never:
// * a read's host write (B response late): the read completes ST_AXI_TIMEOUT and no write
//   to its buffer starts after its completion (no second write);
// * a program's host read (R beats late): ST_AXI_TIMEOUT; once the late beats have come,
//   programs of other pages store their own data (the late beats wrote nothing);
// * a descriptor fetch (R beats late): the descriptor is dropped, REG_DESC_ERR names its
//   ring and index, ERR_DESC_AXI and ERR_AXI_TIMEOUT are set, REG_STAT_DESC_DROP grows by
//   one;
// * a completion write (B late): handled as one AXI error on it: the entry is written again
//   and arrives with the command's own status; ERR_CPL_AXI stays clear (it is set only when
//   the second write fails too and the ring freezes);
// * a program's host read that never gets its response (its read ID stays taken).
// In every case ERR_AXI_TIMEOUT is set and REG_STAT_AXI_TIMEOUT grows by one, reads of
// other dies posted beside it complete exact, the late response comes (the block takes
// it) and the AXI checker sees no protocol error. Afterwards more programs and reads than
// the block has AXI IDs run exact (no ID lost to a late response) and every frame is free.
class idn_test_axi_timeout extends idn_test_recov_base;
  localparam int unsigned TMO_AXI = 2000;
  localparam int unsigned LATE = 7000;  // host cycles, about 3.5 time-outs
  int unsigned blk_next = 600;

  function new(idn_env env_i);
    super.new(env_i, "axi_timeout");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_axi_timeout t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.max_cycles = 4000000;
    env.axi.record_aw = 1;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  task background(int unsigned d);
    int unsigned b;
    b = next_block();
    for (int unsigned i = 1; i < 3 && i < NUM_DIES; i++) begin
      int unsigned o;
      o = (d + i) % NUM_DIES;
      env.preload_page(o, b, i, T_MIN);
      env.fw.post(env.new_read(o, b, i, full_mask(), T_MIN), 3);
    end
  endtask

  // The stalled transaction's response came within bound core cycles (late), or it is
  // still withheld (never).
  task wait_late(int unsigned k, int unsigned bound, string what);
    int unsigned n;
    n = 0;
    while (k >= env.axi.stall_log.size() && n < bound) begin
      env.wait_cycles(100);
      n += 100;
    end
    if (k >= env.axi.stall_log.size()) begin
      idn_dv_log::error($sformatf("axi_timeout: %s: no transaction was stalled", what));
      return;
    end
    while (!env.axi.stall_log[k].delivered && n < bound) begin
      env.wait_cycles(100);
      n += 100;
    end
    if (env.axi.stall_log[k].delay != 0 && !env.axi.stall_log[k].delivered)
      idn_dv_log::error($sformatf(
                        "axi_timeout: %s: the late response (ID %0d) was never taken",
                        what,
                        env.axi.stall_log[k].id
                        ));
  endtask

  task check_after(logic [31:0] tmo0, int unsigned extra_cause, string what);
    bit seen;
    wait_cause(ERR_AXI_TIMEOUT, 20000, seen);
    if (!seen) idn_dv_log::error($sformatf("axi_timeout: %s: ERR_AXI_TIMEOUT not set", what));
    if (extra_cause < ERR_BITS) begin
      wait_cause(extra_cause, 4000, seen);
      if (!seen)
        idn_dv_log::error($sformatf("axi_timeout: %s: ERR_CAUSE bit %0d not set", what, extra_cause
                          ));
    end
    check_count(REG_STAT_AXI_TIMEOUT, tmo0, 1, "REG_STAT_AXI_TIMEOUT", what);
    env.check_resources({"after ", what});
  endtask

  function int unsigned aws_into(idn_cmd c, realtime after);
    int unsigned n;
    n = 0;
    foreach (env.axi.aw_log[i]) begin
      if (env.axi.aw_log[i].at <= after) continue;
      for (int unsigned s = 0; s < c.seg_count && s < SG_SEGMENTS; s++)
      if (env.axi.aw_log[i].addr >= c.seg_addr[s] &&
          env.axi.aw_log[i].addr < c.seg_addr[s] + c.seg_len[s])
        n++;
    end
    return n;
  endfunction

  task case_read_write(int unsigned d);
    idn_cmd c;
    int unsigned k;
    logic [31:0] tmo0;
    string what;
    what = "a read's host write answered late";
    read_reg(REG_STAT_AXI_TIMEOUT, tmo0);
    env.preload_page(d, next_block(), 0, T_MIN);
    c = env.new_read(d, blk_next - 4, 0, full_mask(), T_MIN);
    c.expect_axi_timeout = 1;
    k = env.axi.stall_log.size();
    env.axi.add_stall(0, c.seg_addr[0], c.seg_addr[0] + c.seg_len[0], 1, LATE);
    env.fw.post(c, 0);
    background(d);
    env.fw.wait_idle(400000, what);
    wait_late(k, 40000, what);
    env.wait_cycles(2000);
    if (c.done && aws_into(c, c.completed_at) != 0)
      idn_dv_log::error($sformatf(
                        "axi_timeout: %s: %0d writes to the read's buffer after its completion",
                        what,
                        aws_into(
                            c, c.completed_at
                        )
                        ));
    check_after(tmo0, ERR_BITS, what);
  endtask

  task case_prog_read(int unsigned d, bit never);
    idn_cmd c;
    int unsigned k;
    int unsigned b;
    logic [31:0] tmo0;
    string what;
    what = never ? "a program's host read never answered" : "a program's host read answered late";
    read_reg(REG_STAT_AXI_TIMEOUT, tmo0);
    b = next_block();
    c = env.new_program(d, b, 0, T_MIN);
    c.expect_axi_timeout = 1;
    k = env.axi.stall_log.size();
    env.axi.add_stall(1, c.seg_addr[0], c.seg_addr[0] + c.seg_len[0], 1, never ? 0 : LATE);
    env.fw.post(c, 1);
    background(d);
    env.fw.wait_idle(400000, what);
    wait_late(k, never ? 2000 : 40000, what);
    // Programs that follow the late beats store their own data.
    for (int unsigned i = 0; i < 2; i++) env.fw.post(env.new_program(d, b, 1 + i, T_MIN), 2);
    env.fw.wait_idle(400000, {what, ": programs after it"});
    check_after(tmo0, ERR_BITS, what);
  endtask

  task case_fetch(int unsigned d);
    idn_cmd c;
    int unsigned k;
    logic [31:0] tmo0;
    logic [31:0] drop0;
    longint unsigned a;
    string what;
    what = "a descriptor fetch answered late";
    read_reg(REG_STAT_AXI_TIMEOUT, tmo0);
    read_reg(REG_STAT_DESC_DROP, drop0);
    env.preload_page(d, next_block(), 0, T_MIN);
    c = env.new_read(d, blk_next - 4, 0, full_mask(), T_MIN);
    a = env.fw.ring_base(1) + DESC_BYTES * env.fw.ring_tail[1];
    k = env.axi.stall_log.size();
    env.axi.add_stall(1, a, a + DESC_BYTES, 1, LATE);
    env.fw.post(c, 1);
    wait_late(k, 40000, what);
    env.wait_cycles(2000);
    expect_dropped(c, ERR_DESC_AXI, what);
    check_count(REG_STAT_DESC_DROP, drop0, 1, "REG_STAT_DESC_DROP", what);
    check_after(tmo0, ERR_BITS, what);
  endtask

  task case_cpl(int unsigned d);
    idn_cmd c;
    int unsigned k;
    logic [31:0] tmo0;
    longint unsigned a;
    logic [31:0] v;
    string what;
    what = "a completion write answered late";
    env.fw.wait_idle(400000, {what, ": before"});
    read_reg(REG_STAT_AXI_TIMEOUT, tmo0);
    env.preload_page(d, next_block(), 0, T_MIN);
    c = env.new_read(d, blk_next - 4, 0, full_mask(), T_MIN);
    a = idn_fw_driver::CPL_BASE + CPL_BYTES * env.fw.cpl_head;
    k = env.axi.stall_log.size();
    env.axi.add_stall(0, a, a + CPL_BYTES, 1, LATE);
    env.fw.post(c, 2);
    env.fw.wait_idle(400000, what);
    wait_late(k, 40000, what);
    check_after(tmo0, ERR_BITS, what);
    read_reg(REG_ERR_CAUSE, v);
    if (v[ERR_CPL_AXI])
      idn_dv_log::error($sformatf("axi_timeout: %s: ERR_CPL_AXI set, the second write passed", what
                        ));
  endtask

  virtual task body();
    int unsigned n_after;
    clear_causes();
    env.apb.write(REG_TIMEOUT_AXI, TMO_AXI);
    env.sb.check_op_count = 1;
    for (int unsigned r = 0; r < 2; r++) begin
      case_read_write(r % NUM_DIES);
      case_prog_read((r + 1) % NUM_DIES, 0);
      case_fetch((r + 2) % NUM_DIES);
      case_cpl((r + 3) % NUM_DIES);
    end
    case_prog_read(0, 1);
    // More commands than AXI IDs, programs and reads of the programmed pages.
    n_after = 2 * (CFG.axi_max_reads + CFG.axi_max_writes);
    for (int unsigned i = 0; i < n_after; i++) begin
      int unsigned d;
      d = i % NUM_DIES;
      if (i % 2 == 0) begin
        env.fw.post(env.new_program(d, 700 + 2 * (i / NUM_DIES), 0, T_MIN), i % 4);
      end else begin
        env.preload_page(d, 701 + 2 * (i / NUM_DIES), 0, T_MAX);
        env.fw.post(env.new_read(d, 701 + 2 * (i / NUM_DIES), 0, full_mask(), T_MAX), i % 4);
      end
    end
    env.fw.wait_idle(800000, "commands after the time-outs");
    if (env.axi.stalls_open() != 1)
      idn_dv_log::error(
          $sformatf("axi_timeout: %0d responses still withheld, expected 1", env.axi.stalls_open()
          ));
  endtask
endclass
