// idn_test_bad_desc: one descriptor per validation code, in the specification's order of
// checks: BAD_OPCODE (opcode 0 and an unused opcode), TAG_BUSY (the tag of a read still
// in flight on a slow die), BAD_ADDRESS (die, block and page past the range), BAD_T (below
// t_min and above t_max), BAD_MASK (empty, past page_sectors, partial program), BAD_SGL
// (no segment, more than eight, wrong length sum, a segment across 4 KiB). Each must
// complete with its code and no NAND activity; a valid read afterwards must still work.
class idn_test_bad_desc extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "bad_desc");
  endfunction

  task post_bad(idn_cmd c, string note);
    c.note = note;
    env.fw.post(c, $urandom % 4);
  endtask

  virtual task body();
    idn_cmd slow;
    idn_cmd c;
    int unsigned d;
    int unsigned bd;
    longint unsigned busy_before;
    d  = 2;
    bd = (d + DIES_PER_CH) % NUM_DIES;
    env.preload_page(d, 20, 0, T_MIN);
    env.dies[d].t_r = 20000;
    slow = env.new_read(d, 20, 0, full_mask(), T_MIN);
    env.fw.post(slow, 0);
    env.wait_cycles(200);
    // TAG_BUSY: same tag as the slow read.
    c = env.new_read(bd, 20, 0, 1, T_MIN);
    c.auto_tag = 0;
    c.tag = slow.tag;
    post_bad(c, "tag busy");
    busy_before = 0;
    foreach (env.phy[ch]) if (ch != d / DIES_PER_CH) busy_before += env.phy[ch].busy_entries;
    c = env.new_read(bd, 20, 0, 1, T_MIN);
    c.opcode = 0;
    post_bad(c, "opcode 0");
    c = env.new_read(bd, 20, 0, 1, T_MIN);
    c.opcode = 9;
    post_bad(c, "opcode 9");
    c = env.new_read(NUM_DIES, 20, 0, 1, T_MIN);
    post_bad(c, "die past range");
    c = env.new_read(bd, CFG.blocks_per_die, 0, 1, T_MIN);
    post_bad(c, "block past range");
    c = env.new_read(bd, 20, CFG.pages_per_block, 1, T_MIN);
    post_bad(c, "page past range");
    c = env.new_read(bd, 20, 0, 1, T_MIN - 1);
    post_bad(c, "t below t_min");
    c = env.new_read(bd, 20, 0, 1, T_MAX + 1);
    post_bad(c, "t above t_max");
    c = env.new_program(bd, 20, 0, T_MAX + 1);
    post_bad(c, "program t above t_max");
    c = env.new_read(bd, 20, 0, 1, T_MIN);
    c.mask = 0;
    post_bad(c, "empty mask");
    if (PAGE_SECTORS < 16) begin
      c = env.new_read(bd, 20, 0, 1, T_MIN);
      c.mask = 1 << PAGE_SECTORS;
      post_bad(c, "mask past page_sectors");
    end
    c = env.new_program(bd, 20, 0, T_MIN);
    c.mask = full_mask() >> 1;
    post_bad(c, "partial program");
    c = env.new_read(bd, 20, 0, 1, T_MIN);
    c.seg_count = 0;
    post_bad(c, "no segment");
    c = env.new_read(bd, 20, 0, 1, T_MIN);
    c.seg_count = 9;
    post_bad(c, "nine segments");
    c = env.new_read(bd, 20, 0, 3, T_MIN);
    c.seg_len[c.seg_count-1] -= GRANULE_BYTES;
    post_bad(c, "length sum short");
    c = env.new_read(bd, 20, 0, 1, T_MIN);
    c.seg_count = 1;
    c.seg_len[0] = SECTOR_BYTES;
    c.seg_addr[0] = env.fw.alloc_pages(2) + 4096 - GRANULE_BYTES;
    post_bad(c, "segment across 4 KiB");
    env.fw.wait_idle(100000, "after the bad descriptors");
    begin
      longint unsigned busy_after;
      busy_after = 0;
      foreach (env.phy[ch]) if (ch != d / DIES_PER_CH) busy_after += env.phy[ch].busy_entries;
      if (busy_after != busy_before)
        idn_dv_log::error($sformatf(
                          "bad_desc: %0d PHY entries on other channels", busy_after - busy_before));
    end
    env.dies[d].t_r = 300;
    env.preload_page(bd, 20, 0, T_MIN);
    env.fw.post(env.new_read(bd, 20, 0, full_mask(), T_MIN), 1);
  endtask
endclass
