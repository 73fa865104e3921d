// idn_test_ctrl_ecc: check bits of the command memories (interface contract,
// "Command-memory checks"). Flips stored bits of the tag table (static fields and
// progress), the scheduler-command payload memory and the descriptor buffer through
// idn_dv_cmem_flip, each right after the write of the word of the command under test:
// * one bit in each memory: corrected; the command completes as the reference model
//   predicts (data exact, page programmed as posted) and REG_STAT_CTRL_ECC grows (by at
//   least one per flip of the static fields, the payload and the descriptor buffer; the
//   progress word may be written again before it is read);
// * two adjacent bits among the lowest eight of a command's static tag-table word and of
//   its scheduler payload word (so that both fall in one check word however a row is split
//   into check words): that command completes ST_CTRL_ECC with ERR_CTRL_ECC in
//   REG_ERR_CAUSE (after a static-word error the completion's ring and index may come
//   from the corrupted word: it is matched by its tag); after a payload error its die ran
//   nothing for it; the reads of other dies posted beside it complete exact; every frame
//   is free and no tag busy afterwards;
// * two bits in the tag field of a descriptor in the descriptor buffer: the descriptor is
//   dropped, no completion, REG_DESC_ERR names its ring and index, ERR_CTRL_ECC is set and
//   REG_STAT_DESC_DROP grows by one.
// Afterwards every tag used runs a plain read. Paths and the tag's bit positions are those
// of the memories on main, before the check bits were added (the tag table's u_static_ram
// and u_prog_ram, the scheduler list's u_cmd_ram, the fetch unit's u_stage_ram, each an
// idn_ram_2p whose idn_ram_2clk is u_ram; the tag at bits 16..23 of a stage word, the tag
// field of desc_t at the low end of fe_stage_t): doc/units/frontend.rst names the storage
// instances and their word layout once the check bits are in, and these must follow it.
class idn_test_ctrl_ecc extends idn_test_recov_base;
  localparam string PATH_STATIC = "u_frontend.u_tagtab.u_static_ram.u_ram";
  localparam string PATH_PROG = "u_frontend.u_tagtab.u_prog_ram.u_ram";
  localparam string PATH_SCHED = "u_frontend.u_schedq.u_cmd_ram.u_ram";
  localparam string PATH_STAGE = "u_frontend.u_fetch.u_stage_ram.u_ram";
  localparam int STAGE_TAG_LO = 16;  // tag field of a stage word
  localparam int TAG_BITS = 8;

  int unsigned blk_next = 500;
  bit tags_used[int unsigned];

  function new(idn_env env_i);
    super.new(env_i, "ctrl_ecc");
  endfunction

  virtual function void setup();
    super.setup();
    env.max_cycles = 4000000;
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_ctrl_ecc t;
    t = new(env_i);
    return t;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  // Queues a flip of nbits bits of the word of row (-1: any row) right after its next write.
  function void arm_flip(string path, int row, int unsigned nbits, int bit0 = -1, int bit1 = -1);
    idn_dv_cfg_pkg::cmem_flip_req_t r;
    r.path = path;
    r.row = row;
    r.at_write = 1;
    r.nbits = nbits;
    r.bit0 = bit0;
    r.bit1 = bit1;
    idn_dv_cfg_pkg::cmem_flip_q.push_back(r);
  endfunction

  // The flip was applied (the word was written) within bound core cycles.
  task wait_flip(int unsigned log0, int unsigned bound, string what);
    int unsigned n;
    n = 0;
    while (idn_dv_cfg_pkg::cmem_flip_log.size() == log0 && n < bound) begin
      env.wait_cycles(1);
      n++;
    end
    if (idn_dv_cfg_pkg::cmem_flip_log.size() == log0) begin
      idn_dv_log::error($sformatf(
                        "ctrl_ecc: %s: the flip was never applied (path %s)",
                        what,
                        idn_dv_cfg_pkg::cmem_flip_q.size() != 0 ?
                                  idn_dv_cfg_pkg::cmem_flip_q[0].path : "?"
                        ));
      idn_dv_cfg_pkg::cmem_flip_q.delete();
    end else begin
      idn_dv_log::info($sformatf(
                       "ctrl_ecc: %s: flipped bit %0d%s of row %0d of %0d-bit %s",
                       what,
                       idn_dv_cfg_pkg::cmem_flip_log[log0].bit0,
                       idn_dv_cfg_pkg::cmem_flip_log[log0].nbits > 1 ? $sformatf(
                           " and %0d", idn_dv_cfg_pkg::cmem_flip_log[log0].bit1
                       ) : "",
                       idn_dv_cfg_pkg::cmem_flip_log[log0].row,
                       idn_dv_cfg_pkg::cmem_flip_log[log0].width,
                       idn_dv_cfg_pkg::cmem_flip_log[log0].path
                       ));
    end
  endtask

  // A command of kind k (0 read, 1 program) on die d with its tag taken now.
  function idn_cmd make_cmd(int unsigned d, int unsigned k);
    int unsigned b;
    idn_cmd c;
    b = next_block();
    if (k == 0) begin
      env.preload_page(d, b, 0, T_MAX);
      c = env.new_read(d, b, 0, full_mask(), T_MAX);
    end else begin
      c = env.new_program(d, b, 0, T_MIN);
    end
    return c;
  endfunction

  // Reads of the other dies of the command's channel and of another channel, posted
  // beside it: they must complete exact.
  task background(int unsigned d);
    int unsigned b;
    b = next_block();
    for (int unsigned i = 1; i < 3 && i < NUM_DIES; i++) begin
      int unsigned o;
      o = (d + i * (DIES_PER_CH > 1 ? 1 : DIES_PER_CH)) % NUM_DIES;
      env.preload_page(o, b, i, T_MIN);
      env.fw.post(env.new_read(o, b, i, full_mask(), T_MIN), 3);
    end
  endtask

  // One bit of the command's word in path: corrected, the command exact.
  task single(string path, int unsigned d, int unsigned k, bit by_tag, string what);
    idn_cmd c;
    int unsigned log0;
    c = make_cmd(d, k);
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    log0 = idn_dv_cfg_pkg::cmem_flip_log.size();
    tags_used[c.tag] = 1;
    arm_flip(path, by_tag ? int'(c.tag) : -1, 1);
    env.fw.post(c, k);
    // A flip of the next descriptor-buffer write must meet this descriptor alone.
    if (by_tag) background(d);
    wait_flip(log0, 200000, what);
    env.fw.wait_idle(400000, what);
    env.fw.tag_used.delete(c.tag);
  endtask

  // Two bits of the command's word in path: ST_CTRL_ECC, ERR_CTRL_ECC, the others exact.
  task double(string path, int unsigned d, int unsigned k, bit die_untouched, string what);
    idn_cmd c;
    int unsigned log0;
    int unsigned mark;
    int b0;
    bit seen;
    c = make_cmd(d, k);
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    c.expect_ctrl_ecc = 1;
    tags_used[c.tag] = 1;
    log0 = idn_dv_cfg_pkg::cmem_flip_log.size();
    mark = env.dies[d].arr_log.size();
    b0 = int'($urandom % 7);
    arm_flip(path, int'(c.tag), 2, b0, b0 + 1);
    env.fw.post(c, k);
    background(d);
    wait_flip(log0, 200000, what);
    env.fw.wait_idle(400000, what);
    env.fw.tag_used.delete(c.tag);
    wait_cause(ERR_CTRL_ECC, 4000, seen);
    if (!seen) idn_dv_log::error($sformatf("ctrl_ecc: %s: ERR_CTRL_ECC not set", what));
    if (die_untouched && env.dies[d].touched(idn_ref_model::row_of(c.block, c.page), mark))
      idn_dv_log::error($sformatf(
                        "ctrl_ecc: %s: the die ran an operation for the command (%s)",
                        what,
                        env.dies[d].block_ops(
                            c.block, mark
                        )
                        ));
    env.check_resources({"after ", what});
  endtask

  // Two bits of the tag field of the command's descriptor in the descriptor buffer: dropped.
  task double_desc_tag(int unsigned d, string what);
    idn_cmd c;
    int unsigned log0;
    int b0;
    int b1;
    logic [31:0] drop0;
    read_reg(REG_STAT_DESC_DROP, drop0);
    c = make_cmd(d, 0);
    b0 = STAGE_TAG_LO + int'($urandom % TAG_BITS);
    b1 = STAGE_TAG_LO + (b0 - STAGE_TAG_LO + 1 + int'($urandom % (TAG_BITS - 1))) % TAG_BITS;
    log0 = idn_dv_cfg_pkg::cmem_flip_log.size();
    arm_flip(PATH_STAGE, -1, 2, b0, b1);
    env.fw.post(c, 1);
    wait_flip(log0, 200000, what);
    env.wait_cycles(20000);
    expect_dropped(c, ERR_CTRL_ECC, what);
    check_count(REG_STAT_DESC_DROP, drop0, 1, "REG_STAT_DESC_DROP", what);
    env.check_resources({"after ", what});
  endtask

  virtual task body();
    logic [31:0] fix0;
    int unsigned d;
    env.sb.check_op_count = 1;
    clear_causes();
    read_reg(REG_STAT_CTRL_ECC, fix0);
    d = 0;
    single(PATH_STATIC, d, 0, 1, "one bit of a read's static tag-table word");
    single(PATH_STATIC, d, 1, 1, "one bit of a program's static tag-table word");
    single(PATH_SCHED, d, 0, 1, "one bit of a read's scheduler payload");
    single(PATH_SCHED, d, 1, 1, "one bit of a program's scheduler payload");
    env.fw.wait_idle(400000, "before the descriptor-buffer flips");
    single(PATH_STAGE, d, 0, 0, "one bit of a read's descriptor-buffer word");
    env.fw.wait_idle(400000, "before the next descriptor-buffer flip");
    single(PATH_STAGE, d, 1, 0, "one bit of a program's descriptor-buffer word");
    check_count(REG_STAT_CTRL_ECC, fix0, 6, "REG_STAT_CTRL_ECC", "single-bit flips", 1);
    single(PATH_PROG, d, 0, 1, "one bit of a read's tag-table progress word");
    d = 1 % NUM_DIES;
    double(PATH_STATIC, d, 0, 0, "two bits of a read's static tag-table word");
    double(PATH_STATIC, d, 1, 0, "two bits of a program's static tag-table word");
    double(PATH_SCHED, d, 0, 1, "two bits of a read's scheduler payload");
    double(PATH_SCHED, d, 1, 1, "two bits of a program's scheduler payload");
    env.fw.wait_idle(400000, "before the descriptor tag flip");
    double_desc_tag(d, "two bits of a descriptor's tag in the descriptor buffer");
    // Every tag the flips met runs a plain read afterwards.
    foreach (tags_used[t]) begin
      idn_cmd c;
      c = make_cmd(t % NUM_DIES, 0);
      c.tag = t;
      c.auto_tag = 0;
      env.fw.tag_used[t] = 1;
      env.fw.post(c, t % 4);
      env.fw.wait_cmd(c, 200000);
      env.fw.tag_used.delete(t);
    end
  endtask
endclass
