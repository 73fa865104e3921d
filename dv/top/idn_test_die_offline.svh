// idn_test_die_offline: a die whose recovery reset fails is taken offline (interface
// contract, "Dies taken offline"). The die is made stuck busy under a read and its reset
// made to fail (die model knobs: it stays busy after FFh). Then: its read completes TIMEOUT;
// REG_DIE_OFFLINE (29Ch) shows bit d, ERR_DIE_OFFLINE (REG_ERR_CAUSE bit 5) is set with the
// error interrupt high; the commands that were queued behind the read and the commands
// posted afterwards (read, program, erase) complete DIE_OFFLINE with no bus cycle to the
// die (its bus-cycle count) and no host data moved; the other dies of the channel run
// programs, erases and reads throughout and complete SUCCESS with no FFh. Then the die
// model is healed and firmware writes bit d of REG_DIE_ONLINE (2A0h): the die gets FFh, its
// REG_DIE_OFFLINE bit clears, and reads and a program to it succeed again. Runs on die 1
// and on the last die of the block, then once more on die 1 with the stuck read's plane
// partner (the other plane's block, same page) posted in the same doorbell: the read merge
// window ("Read plane-pair merge window") joins the two into one two-plane read (the die
// model logs one array read of both rows), which sticks, so both complete TIMEOUT with no
// host data moved. The queued read of the other cases is page 3 of another block, which
// the window cannot join to the stuck read.
class idn_test_die_offline extends idn_test_base;
  int unsigned blk_next = 300;

  static function idn_test_base make(idn_env env_i);
    idn_test_die_offline t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "die_offline");
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(300, 5000, 6000);
    env.fw.timeout_read = 3000;
    env.fw.timeout_prog = 20000;
    env.fw.timeout_erase = 20000;
    env.fw.timeout_misc = 4000;
    env.max_cycles = 3000000;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  // Polls a register until (value & mask) == want, at most bound core cycles.
  task poll(logic [11:0] addr, logic [31:0] mask, logic [31:0] want, int unsigned bound,
            output logic [31:0] v, output bit ok);
    int unsigned n;
    n = 0;
    env.apb.read(addr, v);
    while ((v & mask) != want && n < bound) begin
      env.wait_cycles(200);
      n += 200;
      env.apb.read(addr, v);
    end
    ok = (v & mask) == want;
  endtask

  task neighbours(int unsigned d, int unsigned blk, ref idn_cmd q[$]);
    int unsigned c;
    c = d / DIES_PER_CH;
    for (int unsigned k = 0; k < DIES_PER_CH; k++) begin
      int unsigned n;
      idn_cmd p;
      n = c * DIES_PER_CH + k;
      if (n == d) continue;
      p = env.new_program(n, blk, 0, T_MIN);
      env.fw.post(p, 1);
      q.push_back(p);
      env.preload_page(n, blk + 1, 0, T_MIN);
      p = env.new_read(n, blk + 1, 0, full_mask(), T_MIN);
      env.fw.post(p, 2);
      q.push_back(p);
      p = env.new_erase(n, blk + 2);
      env.fw.post(p, 3);
      q.push_back(p);
    end
  endtask

  task run_die(int unsigned d, bit pair = 0);
    idn_cmd victim;
    idn_cmd partner;
    int unsigned log0;
    idn_cmd queued[$];
    idn_cmd later[$];
    idn_cmd healthy[$];
    logic [31:0] v;
    bit ok;
    int unsigned blk;
    int unsigned bus0;
    int unsigned resets0[int unsigned];
    string what;
    what = $sformatf("die_offline: die %0d", d);
    if (pair) what = {what, " (plane pair)"};
    blk = next_block();
    for (int unsigned k = 0; k < DIES_PER_CH; k++) begin
      int unsigned n;
      n = (d / DIES_PER_CH) * DIES_PER_CH + k;
      resets0[n] = env.dies[n].n_reset;
    end
    // The die sticks under its read, and its recovery reset fails.
    env.preload_page(d, blk, 0, T_MIN);
    env.dies[d].reset_fails = 1;
    env.inject_stuck(d);
    victim = env.new_read(d, blk, 0, full_mask(), T_MIN);
    log0   = env.dies[d].arr_log.size();
    env.fw.post(victim, 0, !pair);
    if (pair) begin
      // The other plane's half of the same page, in the victim's doorbell.
      env.preload_page(d, blk + 1, 0, T_MIN);
      partner = env.new_read(d, blk + 1, 0, full_mask(), T_MIN);
      env.fw.post(partner, 0);
      partner.st_allowed.delete();
      partner.st_allowed.push_back(ST_TIMEOUT);
      partner.check_masks   = 0;
      partner.check_counts  = 0;
      partner.check_retries = 0;
    end
    neighbours(d, blk, healthy);
    // Commands queued behind the stuck read: they end DIE_OFFLINE once the die is offline
    // (the die runs one operation at a time, so none reaches it before). The read is not
    // the other plane of the stuck read's page, which the read merge window would join to
    // it as one two-plane read.
    begin
      idn_cmd c;
      env.preload_page(d, blk + 1, 3, T_MIN);
      c = env.new_read(d, blk + 1, 3, full_mask(), T_MIN);
      // (blk + 1, page 3: neither page 0 nor its plane pair.)
      env.fw.post(c, 1);
      queued.push_back(c);
      c = env.new_erase(d, blk + 2);
      env.fw.post(c, 2);
      queued.push_back(c);
      foreach (queued[i]) begin
        queued[i].st_allowed.delete();
        queued[i].st_allowed.push_back(ST_DIE_OFFLINE);
        queued[i].check_masks   = 0;
        queued[i].check_counts  = 0;
        queued[i].check_retries = 0;
      end
    end
    poll(REG_DIE_OFFLINE, 32'(1) << d, 32'(1) << d, 400000, v, ok);
    if (!ok) begin
      idn_dv_log::error($sformatf("%s: REG_DIE_OFFLINE reads %h, bit %0d never set", what, v, d));
      // The die never went offline: heal it so the test can drain.
      env.dies[d].reset_fails = 0;
      env.dies[d].stuck = 0;
      env.fw.wait_idle(400000, what);
      return;
    end
    env.model.offline[d] = 1;
    if (v != (32'(1) << d))
      idn_dv_log::error($sformatf("%s: REG_DIE_OFFLINE reads %h, only bit %0d expected", what, v, d
                        ));
    env.apb.read(REG_ERR_CAUSE, v);
    if (!v[ERR_DIE_OFFLINE])
      idn_dv_log::error($sformatf("%s: REG_ERR_CAUSE %h without ERR_DIE_OFFLINE", what, v));
    env.wait_cycles(50);
    if (env.irq_vif.irq_err !== 1'b1)
      idn_dv_log::error($sformatf("%s: error interrupt low with ERR_DIE_OFFLINE set", what));
    env.apb.write(REG_ERR_CAUSE, v);
    env.fw.wait_cmd(victim, 400000);
    if (victim.done && victim.cpl.status != ST_TIMEOUT)
      idn_dv_log::error($sformatf(
                        "%s: the stuck read completed %h, not TIMEOUT", what, victim.cpl.status));
    foreach (queued[i]) env.fw.wait_cmd(queued[i], 100000);
    if (pair) begin
      bit joined;
      env.fw.wait_cmd(partner, 100000);
      if (partner.done && partner.cpl.status != ST_TIMEOUT)
        idn_dv_log::error(
            $sformatf(
            "%s: the stuck read's plane partner completed %h, not TIMEOUT", what, partner.cpl.status
            ));
      joined = 0;
      for (int unsigned i = log0; i < env.dies[d].arr_log.size(); i++) begin
        int unsigned r0;
        int unsigned r1;
        r0 = env.dies[d].arr_log[i].rows[0];
        r1 = env.dies[d].arr_log[i].rows[1];
        if (env.dies[d].arr_log[i].op == int'(idn_nand_die::ARR_READ) &&
            env.dies[d].arr_log[i].nrows == 2 &&
            (r0 ^ r1) == (idn_ref_model::row_of(
                blk, 0
            ) ^ idn_ref_model::row_of(
                blk + 1, 0
            )) && (r0 == idn_ref_model::row_of(
                blk, 0
            ) || r1 == idn_ref_model::row_of(
                blk, 0
            )))
          joined = 1;
      end
      if (!joined)
        idn_dv_log::error($sformatf(
                          "%s: no two-plane array read of blocks %0d and %0d page 0: %s",
                          what,
                          blk,
                          blk + 1,
                          "the merge window did not join the plane pair"
                          ));
      if (partner.done) env.sb.check_untouched(partner, partner.mask, "stuck plane partner");
      if (victim.done) env.sb.check_untouched(victim, victim.mask, "stuck read");
    end
    // New commands to the offline die: DIE_OFFLINE at once, no bus cycle to it.
    bus0 = env.dies[d].n_bus;
    begin
      idn_cmd c;
      env.preload_page(d, blk + 3, 0, T_MIN);
      c = env.new_read(d, blk + 3, 0, full_mask(), T_MIN);
      env.fw.post(c, 0);
      later.push_back(c);
      c = env.new_program(d, blk + 3, 1, T_MIN);
      env.fw.post(c, 1);
      later.push_back(c);
      c = env.new_erase(d, blk);
      env.fw.post(c, 2);
      later.push_back(c);
    end
    foreach (later[i]) env.fw.wait_cmd(later[i], 100000);
    if (env.dies[d].n_bus != bus0)
      idn_dv_log::error(
          $sformatf(
          "%s: %0d bus cycles to the die while it was offline", what, env.dies[d].n_bus - bus0));
    foreach (queued[i])
      if (queued[i].done) env.sb.check_untouched(queued[i], queued[i].mask, "offline read");
    foreach (later[i])
      if (later[i].done && later[i].opcode == DESC_OP_READ)
        env.sb.check_untouched(later[i], later[i].mask, "offline read");
    env.fw.wait_idle(400000, {what, ": neighbours"});
    for (int unsigned k = 0; k < DIES_PER_CH; k++) begin
      int unsigned n;
      n = (d / DIES_PER_CH) * DIES_PER_CH + k;
      if (n != d && env.dies[n].n_reset != resets0[n])
        idn_dv_log::error(
            $sformatf("%s: neighbour die %0d got %0d FFh", what, n, env.dies[n].n_reset - resets0[n]
            ));
    end
    // Heal the die and bring it back.
    env.dies[d].reset_fails = 0;
    resets0[d] = env.dies[d].n_reset;
    env.apb.write(REG_DIE_ONLINE, 32'(1) << d);
    poll(REG_DIE_OFFLINE, 32'(1) << d, 0, 200000, v, ok);
    if (!ok) idn_dv_log::error($sformatf("%s: still offline after REG_DIE_ONLINE (%h)", what, v));
    if (env.dies[d].n_reset == resets0[d])
      idn_dv_log::error($sformatf("%s: REG_DIE_ONLINE sent no FFh to the die", what));
    env.model.offline.delete(d);
    begin
      idn_cmd c;
      env.preload_page(d, blk + 1, 1, T_MAX);
      env.fw.post(env.new_read(d, blk + 1, 1, full_mask(), T_MAX), 0);
      c = env.new_program(d, blk + 1, 2, T_MIN);
      env.fw.post(c, 1);
      env.fw.wait_idle(200000, {what, ": after REG_DIE_ONLINE"});
      env.fw.post(env.new_read(d, blk + 1, 2, full_mask(), T_MIN), 2);
      env.fw.wait_idle(200000, {what, ": read of the page programmed after REG_DIE_ONLINE"});
    end
    idn_dv_log::info($sformatf("%s: offline and back, %0d neighbour commands", what, healthy.size()
                     ));
  endtask

  virtual task body();
    run_die(1 % NUM_DIES);
    run_die(NUM_DIES - 1);
    run_die(1 % NUM_DIES, 1);
  endtask
endclass
