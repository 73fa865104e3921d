// idn_test_cache_late: cache operations bound late (interface contract, "Cache operations":
// the scheduler sends the next page of the same block, same kind and plane count, at any
// time while a read or program of the die is in flight, and the sequencer chains whatever
// its next slot holds when the decision is due: the end of the read's tR, the program's
// confirm). Each case runs on an idle die with every earlier command complete.
// (a) Read: page 0 of a block is posted alone; once the die model has started its array
// read (tR long), page 1 is posted. Expected: a sequential cache read (31h) after page 0's
// 30h, the chain ended by 3Fh, no 30h of its own for page 1 (one array read of each page).
// (b) Program: page 0 of a fresh block is posted alone; once its 80h is on the die (tADL
// set long, so the data-in, and with it the confirm, comes well after the next page's
// host copy and encoding), page 1 is posted. Expected: page 0 confirmed with 15h, page 1
// with 10h, the die's chain closed; the pages read back exact.
// (c) A read of another block posted during a program: page 0 of a fresh block is posted;
// once its 80h is on the die, a read of another block and page 1 of the program's block
// are posted in one doorbell (the read first). Expected (scheduler chapter, "Reads beside
// a program chain"): the read closes the chain: no 15h, page 0 confirmed with 10h, the
// read's array read before page 1's program, page 1 a plain program (10h); with suspend
// disabled (the default) no suspend on the die. Every case checks that its second post
// came before the decision it aims at (page 0's tR end or confirm), else the case was
// not reached. The scoreboard checks every byte against the reference model.
class idn_test_cache_late extends idn_test_base;
  localparam int unsigned T_R_LONG = 5000;
  localparam int unsigned T_ADL_LONG = 12000;
  int unsigned blk_next = 600;

  static function idn_test_base make(idn_env env_i);
    idn_test_cache_late t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "cache_late");
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(T_R_LONG, 3000, 1500);
    foreach (env.dies[i]) begin
      env.dies[i].t_rcbsy = 30;
      env.dies[i].t_cbsy  = 40;
    end
    env.fw.tm.t_adl = T_ADL_LONG;
    env.fw.timeout_read = 200000;
    env.fw.timeout_prog = 200000;
    env.fw.timeout_misc = 200000;
    env.max_cycles = 3000000;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 2;
    return b;
  endfunction

  // Index of the first command of opcs in die d's command log from index from on, -1 if
  // none.
  function int find_cmd(int unsigned d, byte unsigned opcs[$], int unsigned from);
    for (int unsigned i = from; i < env.dies[d].cmd_log.size(); i++)
    foreach (opcs[k]) if (env.dies[d].cmd_log[i].opc == opcs[k]) return int'(i);
    return -1;
  endfunction

  function int unsigned count_cmd(int unsigned d, byte unsigned opc, int unsigned from);
    int unsigned n;
    n = 0;
    for (int unsigned i = from; i < env.dies[d].cmd_log.size(); i++)
    if (env.dies[d].cmd_log[i].opc == opc) n++;
    return n;
  endfunction

  // First array-log index from from on of an operation op on row, -1 if none.
  function int find_arr(int unsigned d, idn_nand_die::arr_op_e op, int unsigned row,
                        int unsigned from);
    for (int unsigned i = from; i < env.dies[d].arr_log.size(); i++) begin
      if (env.dies[d].arr_log[i].op != int'(op)) continue;
      for (int unsigned k = 0; k < env.dies[d].arr_log[i].nrows && k < 2; k++)
      if (env.dies[d].arr_log[i].rows[k] == row) return int'(i);
    end
    return -1;
  endfunction

  // Waits until die d's command log holds opc from index from on; its index, or -1 with an
  // error after bound core cycles.
  task wait_cmd_on_die(int unsigned d, byte unsigned opc, int unsigned from, int unsigned bound,
                       string what, output int idx);
    byte unsigned opcs[$];
    int unsigned  n;
    opcs.push_back(opc);
    n   = 0;
    idx = find_cmd(d, opcs, from);
    while (idx < 0 && n < bound) begin
      env.wait_cycles(1);
      n++;
      idx = find_cmd(d, opcs, from);
    end
    if (idx < 0)
      idn_dv_log::error($sformatf(
                        "cache_late: %s: no %h on die %0d in %0d cycles", what, opc, d, bound));
  endtask

  function void err(string what, string msg);
    idn_dv_log::error($sformatf("cache_late: %s: %s", what, msg));
  endfunction

  // (a) A read's next page posted during its tR.
  task case_read(int unsigned d);
    string what;
    idn_cmd r0;
    idn_cmd r1;
    int unsigned blk;
    int unsigned clog0;
    int unsigned alog0;
    int unsigned seq0;
    int i30;
    int i31;
    int i3f;
    byte unsigned opcs[$];
    what = $sformatf("read chain, die %0d", d);
    blk  = next_block();
    for (int unsigned p = 0; p < 2; p++) env.preload_page(d, blk, p, T_MAX);
    clog0 = env.dies[d].cmd_log.size();
    alog0 = env.dies[d].arr_log.size();
    seq0 = env.dies[d].n_cache_seq;
    r0 = env.new_read(d, blk, 0, full_mask(), T_MAX);
    env.fw.post(r0, 0);
    wait_cmd_on_die(d, 8'h30, clog0, 100000, what, i30);
    if (i30 < 0) return;
    r1 = env.new_read(d, blk, 1, full_mask(), T_MAX);
    env.fw.post(r1, 1);
    env.fw.wait_idle(400000, {"cache_late: ", what});
    if (r1.posted_cycle >= env.dies[d].cmd_log[i30].at + T_R_LONG)
      err(what, $sformatf(
          "page 1 posted at %0d, after page 0's tR (30h at %0d): not reached",
          r1.posted_cycle,
          env.dies[d].cmd_log[i30].at
          ));
    opcs = '{8'h31};
    i31  = find_cmd(d, opcs, i30 + 1);
    opcs = '{8'h3F};
    i3f  = find_cmd(d, opcs, i30 + 1);
    if (i31 < 0 || env.dies[d].n_cache_seq == seq0)
      err(what, "page 1, posted during page 0's tR, did not chain: no 31h");
    else if (i3f < 0 || i3f < i31) err(what, "no 3Fh after the 31h: the chain was not ended");
    if (count_cmd(d, 8'h30, i30 + 1) != 0)
      err(what, $sformatf(
          "%0d further 30h: page 1 went as a page read of its own", count_cmd(d, 8'h30, i30 + 1)));
    for (int unsigned p = 0; p < 2; p++)
      if (env.dies[d].count_ops(idn_nand_die::ARR_READ, idn_ref_model::row_of(blk, p), alog0) != 1)
        err(what, $sformatf(
            "%0d array reads of page %0d",
            env.dies[d].count_ops(
                idn_nand_die::ARR_READ, idn_ref_model::row_of(blk, p), alog0
            ),
            p
            ));
    idn_dv_log::info($sformatf(
                     "cache_late: %s: 30h at %0d, page 1 posted at %0d, 31h %s, 3Fh %s",
                     what,
                     env.dies[d].cmd_log[i30].at,
                     r1.posted_cycle,
                     i31 < 0 ? "none" : $sformatf(
                         "at %0d", env.dies[d].cmd_log[i31].at
                     ),
                     i3f < 0 ? "none" : $sformatf(
                         "at %0d", env.dies[d].cmd_log[i3f].at
                     )
                     ));
  endtask

  // (b) A program's next page posted during its data-in; (c) with a read of another block
  // posted first in the same doorbell.
  task case_program(int unsigned d, bit with_read);
    string what;
    idn_cmd p0;
    idn_cmd p1;
    idn_cmd r;
    int unsigned blk;
    int unsigned rblk;
    int unsigned clog0;
    int unsigned alog0;
    int unsigned susp0;
    int i80;
    int ic0;
    int ic1;
    int ir;
    int ip1;
    byte unsigned confirms[$];
    if (with_read) what = $sformatf("read during a program, die %0d", d);
    else what = $sformatf("program chain, die %0d", d);
    blk = next_block();
    rblk = next_block() + 1;
    confirms = '{8'h10, 8'h15};
    clog0 = env.dies[d].cmd_log.size();
    alog0 = env.dies[d].arr_log.size();
    susp0 = env.dies[d].n_suspend;
    p0 = env.new_program(d, blk, 0, T_MIN);
    env.fw.post(p0, 0);
    wait_cmd_on_die(d, 8'h80, clog0, 200000, what, i80);
    if (i80 < 0) return;
    p1 = env.new_program(d, blk, 1, T_MIN);
    if (with_read) begin
      env.preload_page(d, rblk, 5, T_MAX);
      r = env.new_read(d, rblk, 5, full_mask(), T_MAX);
      env.fw.post(r, 1, 0);
    end
    env.fw.post(p1, 1);
    env.fw.wait_idle(600000, {"cache_late: ", what});
    ic0 = find_cmd(d, confirms, i80 + 1);
    if (ic0 < 0) begin
      err(what, "page 0 has no confirm");
      return;
    end
    if (env.dies[d].cmd_log[ic0].at <= p1.posted_cycle)
      err(what, $sformatf(
          "page 0 confirmed at %0d, before page 1's post at %0d: not reached",
          env.dies[d].cmd_log[ic0].at,
          p1.posted_cycle
          ));
    ic1 = find_cmd(d, confirms, ic0 + 1);
    if (!with_read) begin
      if (env.dies[d].cmd_log[ic0].opc != 8'h15)
        err(what, $sformatf(
            "page 0 confirmed %h, not 15h: page 1 did not chain", env.dies[d].cmd_log[ic0].opc));
      if (ic1 < 0 || env.dies[d].cmd_log[ic1].opc != 8'h10)
        err(what, "page 1 (the last of the chain) not confirmed with 10h");
    end else begin
      if (count_cmd(d, 8'h15, clog0) != 0)
        err(what, "a 15h: the read queued during the program did not close the chain");
      if (env.dies[d].cmd_log[ic0].opc != 8'h10) err(what, "page 0 not confirmed with 10h");
      if (ic1 < 0 || env.dies[d].cmd_log[ic1].opc != 8'h10)
        err(what, "page 1 not confirmed with 10h");
      ir  = find_arr(d, idn_nand_die::ARR_READ, idn_ref_model::row_of(rblk, 5), alog0);
      ip1 = find_arr(d, idn_nand_die::ARR_PROG, idn_ref_model::row_of(blk, 1), alog0);
      if (ir < 0) err(what, "the read never reached the array");
      else if (ip1 >= 0 && ip1 < ir) err(what, "page 1's program ran before the read");
      if (!env.fw.suspend_en && env.dies[d].n_suspend != susp0)
        err(what, "a suspend with suspend disabled");
    end
    if (env.dies[d].prog_chain_open) err(what, "the die's program chain is still open");
    idn_dv_log::info($sformatf(
                     "cache_late: %s: 80h at %0d, page 1 posted at %0d, confirms %h at %0d, %s",
                     what,
                     env.dies[d].cmd_log[i80].at,
                     p1.posted_cycle,
                     env.dies[d].cmd_log[ic0].opc,
                     env.dies[d].cmd_log[ic0].at,
                     ic1 < 0 ? "none" : $sformatf(
                         "%h at %0d", env.dies[d].cmd_log[ic1].opc, env.dies[d].cmd_log[ic1].at
                     )
                     ));
    // The programmed pages read back.
    for (int unsigned p = 0; p < 2; p++)
      env.fw.post(env.new_read(d, blk, p, full_mask(), T_MIN), 2);
    env.fw.wait_idle(400000, {"cache_late: ", what, ": read-back"});
  endtask

  virtual task body();
    int unsigned dr;
    int unsigned dp;
    int unsigned dc;
    dr = 1 % NUM_DIES;
    dp = (DIES_PER_CH + 1) % NUM_DIES;
    dc = 0;
    case_read(dr);
    case_read(dc);
    case_program(dp, 0);
    case_program(dr, 0);
    case_program(dc, 1);
    case_program(dp, 1);
  endtask
endclass
