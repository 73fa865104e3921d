// idn_test_ctrl_ecc_copies: tag-table words that stay trusted (interface contract,
// "Command-memory words that stay trusted"), through idn_dv_cmem_flip, each flip made
// right after a write of the word of the command under test, while it is in flight. The
// storage instances and word layouts are those of doc/units/frontend.rst: the progress
// word in u_prog_ram and, whole, in u_prog_copy_ram; the completion fields (ring and
// desc_index, the low 18 bits of fe_static_t) in the static word of u_static_ram and again
// in u_cpl_copy_ram ({chk[5:0], ring, desc_index}).
// * two adjacent bits of the tag's progress word in either copy, or of its completion
//   fields in u_cpl_copy_ram: the other copy is used and the bad one written back, so the
//   command completes with the status and data the reference model predicts,
//   REG_STAT_CTRL_ECC grows, no tag stays busy and every frame is free;
// * two adjacent bits of the static word outside its completion fields (the retry fields
//   just above ring and desc_index, so both fall in the word's check word): the command
//   ends ST_CTRL_ECC with ERR_CTRL_ECC, and its completion carries the trusted ring and
//   index (the scoreboard matches it by ring, index and tag: a completion it can match only
//   by its tag is an error here), every resource returned.
// Reads and programs, on two dies, beside reads of other dies that must complete exact.
// Not covered: both copies of one word uncorrectable at once.
class idn_test_ctrl_ecc_copies extends idn_test_ctrl_ecc;
  // fe_static_t from its low end: desc_index, ring, then retry_first and retry_max.
  localparam int STATIC_REST_LO = idn_cfg_pkg::RING_IDX_BITS + 2;
  localparam int STATIC_REST_BITS = 8;
  localparam string PATH_PROG_COPY = "u_frontend.u_tagtab.u_prog_copy_ram.u_ram";
  localparam string PATH_CPL_COPY = "u_frontend.u_tagtab.u_cpl_copy_ram.u_ram";
  localparam int CPL_COPY_DATA_BITS = idn_cfg_pkg::RING_IDX_BITS + 2;

  function new(idn_env env_i);
    super.new(env_i);
    name = "ctrl_ecc_copies";
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_ctrl_ecc_copies t;
    t = new(env_i);
    return t;
  endfunction

  // Two adjacent bits among the low nbits of the command's word in one copy (path).
  task copy_double(string path, int nbits, int unsigned d, int unsigned k, string what);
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
    b0 = int'($urandom % (nbits - 1));
    arm_flip(path, int'(c.tag), 2, b0, b0 + 1);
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
      copy_double(PATH_PROG, 8, d, 0, "two bits of a read's progress word, first copy");
      copy_double(PATH_PROG, 8, d, 1, "two bits of a program's progress word, first copy");
      copy_double(PATH_PROG_COPY, 8, d, 0, "two bits of a read's progress word, second copy");
      copy_double(PATH_PROG_COPY, 8, d, 1, "two bits of a program's progress word, second copy");
      copy_double(PATH_CPL_COPY, CPL_COPY_DATA_BITS, d, 0,
                  "two bits of a read's completion-field copy");
      copy_double(PATH_CPL_COPY, CPL_COPY_DATA_BITS, d, 1,
                  "two bits of a program's completion-field copy");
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
