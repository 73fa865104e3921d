// idn_test_retry_default_after_reset: the read-retry default after a recovery reset
// (interface contract, "Recovery reset command"). With the retry feature valid and
// REG_RETRY_DEFAULT set to a value no retry step uses, each die that takes a recovery
// reset must get a set-features of the retry feature address with REG_RETRY_DEFAULT after
// that reset and before its next array operation, and must hold that value after it. Each
// die is first left at a retry step (backdoor feature value, as a read retry that ended in
// the middle of its table would leave it). Recovery resets: a die time-out (FFh), a die
// time-out with REG_RECOV_CTRL.reset_lun (FAh), and a channel reset for a bus fault (FFh
// to every die of the channel; a die stops driving in its data-out). After each reset
// every reset die serves a read (the next operation) and the check above is made on the
// die's logs.
class idn_test_retry_default_after_reset extends idn_test_recov_base;
  localparam logic [31:0] DEFAULT = 32'h0000_5A17;
  int unsigned blk_next = 960;

  function new(idn_env env_i);
    super.new(env_i, "retry_default_after_reset");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_retry_default_after_reset t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.retry_defined = 1;
    env.fw.retry_default = DEFAULT;
    env.fw.timeout_read = 3000;
    env.fw.timeout_prog = 12000;
    env.fw.timeout_erase = 12000;
    env.fw.timeout_misc = 4000;
    env.max_cycles = 3000000;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  // The cycle of die d's last reset command (FFh or FAh) from at on, 0 if none.
  function longint unsigned last_reset(int unsigned d, longint unsigned at);
    longint unsigned r;
    r = 0;
    foreach (env.dies[d].cmd_log[i])
    if (env.dies[d].cmd_log[i].at >= at && env.dies[d].cmd_log[i].opc inside {8'hFF, 8'hFA})
      r = env.dies[d].cmd_log[i].at;
    return r;
  endfunction

  // After die d's reset at rst: a default feature write before its first array operation.
  function void check_die(int unsigned d, longint unsigned rst, string what);
    longint unsigned first_op;
    bit have_op;
    bit wrote;
    byte unsigned fa;
    fa = env.fw.retry_feat_addr;
    have_op = 0;
    first_op = 0;
    foreach (env.dies[d].arr_log[i]) begin
      if (env.dies[d].arr_log[i].at > rst && env.dies[d].arr_log[i].op != int'(
              idn_nand_die::ARR_RESET
          )) begin
        first_op = env.dies[d].arr_log[i].at;
        have_op  = 1;
        break;
      end
    end
    if (!have_op) begin
      idn_dv_log::error(
          $sformatf("retry_default_after_reset: %s: die %0d ran nothing after the reset", what, d));
      return;
    end
    wrote = 0;
    foreach (env.dies[d].feat_log[i]) begin
      if (env.dies[d].feat_log[i].at > rst && env.dies[d].feat_log[i].at < first_op &&
          env.dies[d].feat_log[i].addr == fa && env.dies[d].feat_log[i].value == DEFAULT)
        wrote = 1;
    end
    if (!wrote)
      idn_dv_log::error($sformatf(
                        "retry_default_after_reset: %s: die %0d: no write of %h to feature %h %s",
                        what,
                        d,
                        DEFAULT,
                        fa,
                        "between its reset and its next operation"
                        ));
    if (!env.dies[d].features.exists(fa) || env.dies[d].features[fa] !== DEFAULT)
      idn_dv_log::error($sformatf(
                        "retry_default_after_reset: %s: die %0d holds feature %h = %h",
                        what,
                        d,
                        fa,
                        env.dies[d].features.exists(
                            fa
                        ) ? env.dies[d].features[fa] : 32'hx
                        ));
  endfunction

  // Leaves every die of the channel at a retry step.
  function void at_retry_step(int unsigned ch);
    for (int unsigned k = 0; k < DIES_PER_CH; k++)
    env.dies[ch*DIES_PER_CH+k].features[env.fw.retry_feat_addr] = env.fw.retry_table[3];
  endfunction

  // The reset dies each serve a read, then each is checked.
  task after_reset(int unsigned dies[$], longint unsigned t0, string what);
    longint unsigned rst[int unsigned];
    foreach (dies[i]) begin
      rst[dies[i]] = last_reset(dies[i], t0);
      if (rst[dies[i]] == 0)
        idn_dv_log::error($sformatf(
                          "retry_default_after_reset: %s: die %0d was not reset", what, dies[i]));
    end
    foreach (dies[i]) begin
      int unsigned b;
      b = next_block();
      env.preload_page(dies[i], b, 0, T_MIN);
      env.fw.post(env.new_read(dies[i], b, 0, full_mask(), T_MIN), i % 4);
    end
    env.fw.wait_idle(400000, {what, ": reads after the reset"});
    foreach (dies[i]) if (rst[dies[i]] != 0) check_die(dies[i], rst[dies[i]], what);
  endtask

  task die_timeout(int unsigned d, bit lun, string what);
    longint unsigned t0;
    int unsigned b;
    int unsigned one[$];
    env.fw.wait_idle(400000, {what, ": before"});
    env.apb.write(REG_RECOV_CTRL, 32'(RST_REISSUE_MAX) | (32'(lun) << 8));
    at_retry_step(d / DIES_PER_CH);
    t0 = env.dies[d].now;
    b  = next_block();
    env.preload_page(d, b, 0, T_MIN);
    env.inject_stuck(d);
    env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), 0);
    env.fw.wait_idle(400000, what);
    one.push_back(d);
    after_reset(one, t0, what);
  endtask

  task chan_reset(int unsigned ch, string what);
    longint unsigned t0;
    int unsigned b;
    int unsigned d;
    int unsigned all[$];
    env.fw.wait_idle(400000, {what, ": before"});
    env.apb.write(REG_RECOV_CTRL, 32'(RST_REISSUE_MAX));
    at_retry_step(ch);
    d  = ch * DIES_PER_CH;
    t0 = env.dies[d].now;
    b  = next_block();
    env.preload_page(d, b, 0, T_MIN);
    env.inject_stop_dout(d, 1 + $urandom % (PAGE_BYTES / 2));
    env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), 0);
    env.fw.wait_idle(400000, what);
    for (int unsigned k = 0; k < DIES_PER_CH; k++) all.push_back(ch * DIES_PER_CH + k);
    after_reset(all, t0, what);
  endtask

  virtual task body();
    die_timeout(0, 0, "die time-out, FFh");
    die_timeout(1 % NUM_DIES, 1, "die time-out, RESET LUN");
    chan_reset(0, "channel reset");
    if (NUM_CH > 1) die_timeout(DIES_PER_CH, 0, "die time-out on channel 1, FFh");
  endtask
endclass
