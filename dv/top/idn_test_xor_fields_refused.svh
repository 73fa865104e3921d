// idn_test_xor_fields_refused: the descriptor's XOR fields are refused until the XOR
// commands are built. A program with the XOR add flag (dword 2 bit 27), a program with a
// reserved XOR arg bit, a read with the automatic-rebuild flag and a raw read with it
// complete ST_XOR_ERROR with xor_info XE_BAD_FIELDS, with no array operation on their die
// and no host data written (a read's buffer keeps its fill pattern); opcodes 5 (rebuild)
// and 6 (parity program) complete ST_BAD_OPCODE. The refused program's page then reads
// ERASED and the read's page reads back its data, so the die kept serving. Expected
// statuses and xor_info from the reference model.
class idn_test_xor_fields_refused extends idn_test_base;
  idn_cmd refused[$];

  function new(idn_env env_i);
    super.new(env_i, "xor_fields_refused");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_xor_fields_refused t;
    t = new(env_i);
    return t;
  endfunction

  // Post c with its descriptor's XOR arg set to arg (and opcode op when non-zero).
  local task post_xor(idn_cmd c, int unsigned arg, int unsigned ring, int unsigned op = 0);
    desc_t dsc;
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    if (op != 0) c.opcode = op;
    dsc = c.pack();
    dsc.rsvd2.arg = arg[XOR_ARG_BITS-1:0];
    c.raw_desc = dsc;
    c.corrupt_desc = 1;
    env.fw.post(c, ring);
    refused.push_back(c);
  endtask

  virtual task body();
    int unsigned d;
    idn_cmd c;
    env.sb.check_op_count = 1;
    env.sb.check_no_die_op = 1;
    d = 2 % NUM_DIES;
    // Each refused command on a page of its own, so the die's log attributes nothing wrongly.
    for (int unsigned pg = 0; pg < 3; pg++) env.preload_page(d, 600, pg, T_MIN);
    post_xor(env.new_program(d, 602, 0, T_MIN), 1 << XOR_ARG_ADD, 0);
    post_xor(env.new_program(d, 602, 1, T_MIN), 2, 1);
    post_xor(env.new_read(d, 600, 0, full_mask(), T_MIN), 1 << XOR_ARG_AUTO, 2);
    post_xor(env.new_read(d, 600, 1, 1, T_MIN, 1), 1 << XOR_ARG_AUTO, 3);
    post_xor(env.new_read(d, 600, 2, full_mask(), T_MIN), 0, 0, DESC_OP_REBUILD);
    post_xor(env.new_program(d, 604, 0, T_MIN), 1, 1, DESC_OP_XOR_PARITY);
    foreach (refused[i]) begin
      c = refused[i];
      env.fw.wait_cmd(c, 200000);
      env.fw.tag_used.delete(c.tag);
      if (!c.exp_rejected)
        idn_dv_log::error($sformatf("xor_fields_refused: %s: the model accepts it", c.describe()));
      if (c.done && c.cpl.status == ST_XOR_ERROR && 32'(c.cpl.xor_info) != env.model.exp_xor_info(
              c
          ))
        idn_dv_log::error($sformatf(
                          "xor_fields_refused: %s: xor_info %0d, expected %0d",
                          c.describe(),
                          c.cpl.xor_info,
                          env.model.exp_xor_info(
                              c
                          )
                          ));
    end
    env.fw.post(env.new_read(d, 602, 0, full_mask(), T_MIN), 0);
    env.fw.post(env.new_read(d, 602, 1, full_mask(), T_MIN), 1);
    for (int unsigned pg = 0; pg < 3; pg++)
      env.fw.post(env.new_read(d, 600, pg, full_mask(), T_MIN), 2);
    env.fw.post(env.new_read(d, 604, 0, full_mask(), T_MIN), 3);
  endtask
endclass
