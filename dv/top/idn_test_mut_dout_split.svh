// idn_test_mut_dout_split: the data out of a two-plane read split at sector boundaries by
// another die's commands. Die A (die 0) runs two-plane reads whose planes have different
// sector masks (plane 1 shorter, or the two masks apart): an erase on A first keeps the die
// busy, so both reads wait in its queue and merge (reads never wait for a partner). Once
// A's page read runs, die B (die 1, same channel) gets a queue of short erases, so its
// erase commands and status polls wait for the bus during A's data out and split it. After a split the data out resumes in the same plane with a change
// column at the next sector of that plane's mask. The scoreboard checks every delivered
// byte against the reference model; the test fails when die A saw no change column beyond
// those its masks need (no data out was split, so the case was not run).
class idn_test_mut_dout_split extends idn_test_base;
  localparam int unsigned DIE_A = 0;
  localparam int unsigned DIE_B = 1;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned B_ERASES = 10;

  // The factory's constructor of this test.
  static function idn_test_base make(idn_env env_i);
    idn_test_mut_dout_split t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "mut_dout_split");
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(300, 900, 2000);
    env.dies[DIE_B].t_bers = 100;
  endfunction

  // Change columns a data out of one plane needs without splits: one per run of
  // consecutive sectors of its mask.
  function int unsigned runs(int unsigned mask);
    int unsigned n;
    n = 0;
    for (int unsigned s = 0; s < PAGE_SECTORS; s++) if (mask[s] && (s == 0 || !mask[s-1])) n++;
    return n;
  endfunction

  // Waits until the die's array runs op: the erase that holds the reads in the queue, then
  // the page read whose data out the erases of die B are to meet.
  task wait_op(int unsigned d, idn_nand_die::arr_op_e op);
    int unsigned n;
    n = 0;
    while (env.dies[d].arr_op != op && n < 20000) begin
      env.wait_cycles(1);
      n++;
    end
    if (n == 20000)
      idn_dv_log::error($sformatf("mut_dout_split: die %0d never ran %s", d, op.name()));
  endtask

  virtual task body();
    int unsigned full;
    int unsigned masks0[ROUNDS];
    int unsigned masks1[ROUNDS];
    int unsigned needed;
    int unsigned chg_before;
    full = full_mask();
    // Plane 0 whole, plane 1 one sector or the upper half; plane 0 with a gap.
    masks0 = '{full, full, full, full & ~2, full, full & ~1};
    masks1 = '{1, 1 << (PAGE_SECTORS - 1), full >> (PAGE_SECTORS / 2), 1, 2, full};
    needed = 0;
    chg_before = env.dies[DIE_A].n_chg_rcol;
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      env.preload_page(DIE_A, 20, r, T_MIN);
      env.preload_page(DIE_A, 21, r, T_MIN);
      env.fw.post(env.new_erase(DIE_A, 40 + 2 * r), 1);
      wait_op(DIE_A, idn_nand_die::ARR_ERASE);
      env.fw.post(env.new_read(DIE_A, 20, r, masks0[r], T_MIN), 0, 0);
      env.fw.post(env.new_read(DIE_A, 21, r, masks1[r], T_MIN), 0, 0);
      env.fw.ring_doorbell(0);
      wait_op(DIE_A, idn_nand_die::ARR_READ);
      for (int unsigned k = 0; k < B_ERASES; k++) env.fw.post(env.new_erase(DIE_B, 2 * k), 2, 0);
      env.fw.ring_doorbell(2);
      env.fw.wait_idle(200000, $sformatf("after round %0d", r));
      needed += runs(masks0[r]) + runs(masks1[r]);
    end
    if (env.dies[DIE_A].n_read_2plane == 0)
      idn_dv_log::error("mut_dout_split: die A ran no two-plane read");
    idn_dv_log::info($sformatf(
                     "mut_dout_split: %0d change columns on die A, %0d without splits",
                     env.dies[DIE_A].n_chg_rcol - chg_before,
                     needed
                     ));
    if (env.dies[DIE_A].n_chg_rcol - chg_before <= needed)
      idn_dv_log::error($sformatf(
                        "mut_dout_split: no data out of die A was split (%0d change columns)",
                        env.dies[DIE_A].n_chg_rcol - chg_before
                        ));
  endtask
endclass
