// idn_test_cpl_wr_deadlock: the DMA write entries kept for completions. Four reads on one
// die and three erases on each of three other dies are posted while every AXI write response
// is held for 15,000 host cycles, so the reads' host writes finish and wait for their B
// responses while the erases' completions need a write entry. The erase time differs per
// round (before, while and after the reads' host writes fill the write entries). After the
// release every command must complete exactly once, each within release_bound host cycles
// of the release, or of the end of the erases where they outlast the hold, plus the array
// read and data out of every read not done at the release (far below the firmware's
// time-outs, so a time-out cannot end the test).
// Boot-sized (the same workload runs in datacenter).
class idn_test_cpl_wr_deadlock extends idn_test_base;
  int unsigned hold_cycles = 15000;
  int unsigned release_bound = 10000;
  bit hung;
  // Erase time of each round, in core cycles.
  localparam int unsigned ROUNDS = 6;
  int unsigned t_bers[ROUNDS] = '{1500, 3000, 4500, 6000, 8000, 10000};

  function new(idn_env env_i);
    super.new(env_i, "cpl_wr_deadlock");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_cpl_wr_deadlock t;
    t = new(env_i);
    return t;
  endfunction

  local task round(int unsigned r);
    idn_cmd cmds[$];
    longint unsigned released;
    int unsigned rd_die;
    int unsigned aw0;
    int unsigned bound;
    rd_die = (r * DIES_PER_CH) % NUM_DIES;
    for (int unsigned i = 0; i < 4; i++) env.preload_page(rd_die, 400 + r * 8 + 2 * i, 0, T_MIN);
    for (int unsigned k = 1; k <= 3; k++) begin
      int unsigned d;
      d = (rd_die + k) % NUM_DIES;
      env.preload_page(d, 402 + r * 8, 0, T_MIN);
    end
    env.axi.hold_b(hold_cycles);
    for (int unsigned i = 0; i < 4; i++) begin
      idn_cmd c;
      c = env.new_read(rd_die, 400 + r * 8 + 2 * i, 0, full_mask(), T_MIN);
      env.fw.post(c, i % 4, 0);
      cmds.push_back(c);
    end
    foreach (env.dies[i]) env.dies[i].t_bers = t_bers[r];
    for (int unsigned k = 1; k <= 3; k++) begin
      for (int unsigned j = 0; j < 3; j++) begin
        idn_cmd c;
        c = env.new_erase((rd_die + k) % NUM_DIES, 402 + r * 8 + 2 * j);
        env.fw.post(c, (k + j) % 4, 0);
        cmds.push_back(c);
      end
    end
    env.fw.ring_owed_doorbells();
    aw0 = env.axi.burst_seq;
    while (env.axi.cycle < env.axi.b_hold_until) env.wait_cycles(16);
    released = env.axi.cycle;
    idn_dv_log::info($sformatf(
                     "cpl_wr_deadlock: round %0d: %0d of %0d done, %0d write bursts issued, %0d %s",
                     r,
                     count_done(
                         cmds
                     ),
                     cmds.size(),
                     env.axi.burst_seq - aw0,
                     env.axi.wr_out,
                     "waiting for their responses at the release"
                     ));
    if (env.axi.burst_seq == aw0)
      idn_dv_log::error("cpl_wr_deadlock: no write issued while the responses were held");
    // The bound runs from the release or, when a die's three erases outlast the hold, from
    // the end of that NAND work (three erase times, host cycles at 5/4 per core cycle).
    // With every write response held, the reads' host writes cannot finish, so the read
    // die's data out stops behind them: the NAND work of the reads not done at the release
    // (array read and the page's data out at dq_beats bytes per core cycle, one read after
    // the other on their die) may all fall after it. A 16 KiB page takes about 4,900 core
    // cycles to leave the die, so four of them do not fit in release_bound alone.
    bound = release_bound + ((3 * t_bers[r] * 5 / 4 > hold_cycles) ?
                             (3 * t_bers[r] * 5 / 4 - hold_cycles) : 0);
    for (int unsigned i = 0; i < 4; i++)
      if (!cmds[i].done) bound += (env.dies[rd_die].t_r + PAGE_BYTES / BEATS) * 5 / 4;
    while (count_done(cmds) != cmds.size() && env.axi.cycle - released < bound) env.wait_cycles(16);
    if (count_done(cmds) != cmds.size()) begin
      idn_dv_log::error($sformatf(
                        "cpl_wr_deadlock: round %0d: %0d of %0d commands done %0d host cycles %s",
                        r,
                        count_done(
                            cmds
                        ),
                        cmds.size(),
                        bound,
                        "after the write responses were released"
                        ));
      foreach (cmds[i])
      if (!cmds[i].done)
        idn_dv_log::info($sformatf("cpl_wr_deadlock: pending %s", cmds[i].describe()));
      // Hung: the later rounds and the end-of-test drain would only wait for the watchdog.
      hung = 1;
      drain_cycles = 1000;
      return;
    end else begin
      idn_dv_log::info($sformatf(
                       "cpl_wr_deadlock: round %0d: all %0d done %0d host cycles %s",
                       r,
                       cmds.size(),
                       env.axi.cycle - released,
                       "after the release"
                       ));
    end
    env.fw.wait_idle(200000, $sformatf("after round %0d", r));
  endtask

  local function int unsigned count_done(const ref idn_cmd cmds[$]);
    int unsigned n;
    n = 0;
    foreach (cmds[i]) if (cmds[i].done) n++;
    return n;
  endfunction

  virtual task body();
    env.sb.check_op_count = 1;
    for (int unsigned r = 0; r < ROUNDS && !hung; r++) round(r);
    foreach (env.dies[i]) env.dies[i].t_bers = 1500;
  endtask
endclass
