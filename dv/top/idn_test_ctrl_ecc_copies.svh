// idn_test_ctrl_ecc_copies: tag-table words that stay trusted (interface contract,
// "Command-memory words that stay trusted"), through idn_dv_cmem_flip, each flip made
// right after a write of the word of the command under test, while it is in flight:
// * two adjacent bits of the tag's progress word in its first copy (the tag table's
//   u_prog_ram): the progress word is kept whole in a second copy, which is used and
//   written back, so the command completes with the status and data the reference model
//   predicts, REG_STAT_CTRL_ECC grows, no tag stays busy and every frame is free;
// * two adjacent bits of the static word outside its completion fields (the retry fields
//   just above ring and desc_index in fe_static_t, so both fall in the word's check word):
//   the command ends ST_CTRL_ECC with ERR_CTRL_ECC, and its completion carries the trusted
//   ring and index (the scoreboard matches it by ring, index and tag: a completion it can
//   match only by its tag is an error here), every resource returned.
// Reads and programs, on two dies, beside reads of other dies that must complete exact.
// Not covered: two bits in one copy of the static word's completion fields, and flips in
// the second copies, whose storage instances and word layout are named in the tag table's
// unit chapter once the copies are built; this test must add them then.
class idn_test_ctrl_ecc_copies extends idn_test_ctrl_ecc;
  // fe_static_t from its low end: desc_index, ring, then retry_first and retry_max.
  localparam int STATIC_REST_LO = idn_cfg_pkg::RING_IDX_BITS + 2;
  localparam int STATIC_REST_BITS = 8;

  function new(idn_env env_i);
    super.new(env_i);
    name = "ctrl_ecc_copies";
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_ctrl_ecc_copies t;
    t = new(env_i);
    return t;
  endfunction

  task prog_double(int unsigned d, int unsigned k, string what);
    idn_cmd c;
    int unsigned log0;
    int b0;
    logic [31:0] fix0;
    read_reg(REG_STAT_CTRL_ECC, fix0);
    c = make_cmd(d, k);
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    tags_used[c.tag] = 1;
    log0 = idn_dv_cfg_pkg::cmem_flip_log.size();
    b0 = int'($urandom % 7);
    arm_flip(PATH_PROG, int'(c.tag), 2, b0, b0 + 1);
    env.fw.post(c, k);
    background(d);
    wait_flip(log0, 200000, what);
    env.fw.wait_idle(400000, what);
    env.fw.tag_used.delete(c.tag);
    check_count(REG_STAT_CTRL_ECC, fix0, 1, "REG_STAT_CTRL_ECC", what, 1);
    env.check_resources({"after ", what});
  endtask

  task static_rest_double(int unsigned d, int unsigned k, string what);
    idn_cmd c;
    int unsigned log0;
    int unsigned by_tag0;
    int b0;
    bit seen;
    c = make_cmd(d, k);
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    c.expect_ctrl_ecc = 1;
    tags_used[c.tag] = 1;
    log0 = idn_dv_cfg_pkg::cmem_flip_log.size();
    by_tag0 = env.sb.n_ctrl_ecc_by_tag;
    b0 = STATIC_REST_LO + int'($urandom % (STATIC_REST_BITS - 1));
    arm_flip(PATH_STATIC, int'(c.tag), 2, b0, b0 + 1);
    env.fw.post(c, k);
    background(d);
    wait_flip(log0, 200000, what);
    env.fw.wait_idle(400000, what);
    env.fw.tag_used.delete(c.tag);
    wait_cause(ERR_CTRL_ECC, 4000, seen);
    if (!seen) idn_dv_log::error($sformatf("ctrl_ecc_copies: %s: ERR_CTRL_ECC not set", what));
    if (env.sb.n_ctrl_ecc_by_tag != by_tag0)
      idn_dv_log::error(
          $sformatf(
          "ctrl_ecc_copies: %s: the completion's ring and index are not the command's", what));
    env.check_resources({"after ", what});
  endtask

  virtual task body();
    env.sb.check_op_count = 1;
    clear_causes();
    for (int unsigned r = 0; r < 2; r++) begin
      int unsigned d;
      d = r % NUM_DIES;
      prog_double(d, 0, "two bits of a read's progress word, first copy");
      prog_double(d, 1, "two bits of a program's progress word, first copy");
      static_rest_double(d, 0, "two bits of a read's static word outside its completion fields");
      static_rest_double(d, 1, "two bits of a program's static word outside its completion fields");
    end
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
