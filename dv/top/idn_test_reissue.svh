// idn_test_reissue: reads issued again after a channel reset (interface contract, "Reads
// re-issued after a channel reset"). A bus fault on die A of channel 0 (the die stops
// driving in its data-out, so the adapter's byte wait expires: PEV_TIMEOUT, a channel
// reset) cuts the operation die B of the same channel runs in its array (a long tR or
// tPROG); A's read completes TIMEOUT (the die whose wait expired). Cases, each checked
// against the reference model (exp_cuts) and REG_STAT_REISSUE:
// * REG_RECOV_CTRL reissue_max 2, B's read cut once: issued again, SUCCESS with exact
//   data, two array reads of its page on B, REG_STAT_REISSUE grows by one;
// * reissue_max 0: B's read cut once completes CHAN_RESET, REG_STAT_REISSUE unchanged;
// * a program on B cut once: CHAN_RESET (never re-issued), REG_STAT_REISSUE unchanged;
// * reissue_max 1, B's read cut twice (a second fault on A while the re-issued read runs):
//   CHAN_RESET, REG_STAT_REISSUE grows by one.
// Every case checks that B got the channel reset's FFh while its operation ran (else the
// case did not happen and fails); a read on the other channel runs beside each case and
// completes exact; every frame is free and no tag busy afterwards.
class idn_test_reissue extends idn_test_recov_base;
  localparam int unsigned LONG_BUSY = 30000;
  int unsigned blk_next = 800;
  int unsigned die_a;
  int unsigned die_b;

  function new(idn_env env_i);
    super.new(env_i, "reissue");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_reissue t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(300, 900, 1500);
    env.fw.timeout_misc = 4000;
    env.fw.timeout_read = 100000;
    env.fw.timeout_prog = 100000;
    env.max_cycles = 3000000;
    die_a = 0;
    die_b = 1 % DIES_PER_CH;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  task set_reissue_max(int unsigned n);
    env.apb.write(REG_RECOV_CTRL, n);
    env.model.reissue_max = n;
  endtask

  // A read of die A that stops in its data-out: the channel reset.
  task fault_a();
    int unsigned b;
    idn_cmd c;
    b = next_block();
    env.preload_page(die_a, b, 0, T_MIN);
    env.inject_stop_dout(die_a, 1 + $urandom % (PAGE_BYTES / 2));
    c = env.new_read(die_a, b, 0, full_mask(), T_MIN);
    env.fw.post(c, 0);
  endtask

  // Waits until die B got n FFh from cycle at on.
  task wait_resets(longint unsigned at, int unsigned n, int unsigned bound, string what);
    int unsigned k;
    k = 0;
    while (cmds_since(
        die_b, 8'hFF, at
    ) < n && k < bound) begin
      env.wait_cycles(16);
      k += 16;
    end
    if (cmds_since(die_b, 8'hFF, at) < n)
      idn_dv_log::error($sformatf(
                        "reissue: %s: die %0d got %0d FFh, expected %0d (no channel reset)",
                        what,
                        die_b,
                        cmds_since(
                            die_b, 8'hFF, at
                        ),
                        n
                        ));
  endtask

  // One case: B runs op (0 read, 1 program), cut cuts times.
  task one(int unsigned reissue_max, int unsigned op, int unsigned cuts, int unsigned want_reissue,
           string what);
    logic [31:0] re0;
    longint unsigned t0;
    int unsigned b;
    int unsigned mark;
    idn_cmd c;
    env.fw.wait_idle(400000, {what, ": before"});
    set_reissue_max(reissue_max);
    read_reg(REG_STAT_REISSUE, re0);
    clear_causes();
    b = next_block();
    mark = env.dies[die_b].arr_log.size();
    if (op == 0) begin
      env.dies[die_b].t_r = LONG_BUSY;
      env.preload_page(die_b, b, 0, T_MAX);
      c = env.new_read(die_b, b, 0, full_mask(), T_MAX);
    end else begin
      env.dies[die_b].t_prog = LONG_BUSY;
      c = env.new_program(die_b, b, 0, T_MIN);
    end
    c.exp_cuts = cuts;
    t0 = env.dies[die_b].now;
    env.fw.post(c, 1);
    if (NUM_CH > 1) begin
      int unsigned o;
      o = DIES_PER_CH + (op % DIES_PER_CH);
      env.preload_page(o, b, 1, T_MIN);
      env.fw.post(env.new_read(o, b, 1, full_mask(), T_MIN), 3);
    end
    for (int unsigned i = 0; i < cuts; i++) begin
      wait_die_op(die_b, op == 0 ? idn_nand_die::ARR_READ : idn_nand_die::ARR_PROG, 200000,
                  $sformatf("%s, cut %0d", what, i));
      fault_a();
      wait_resets(t0, i + 1, 200000, what);
    end
    env.fw.wait_idle(800000, what);
    env.dies[die_b].t_r = 300;
    env.dies[die_b].t_prog = 900;
    check_count(REG_STAT_REISSUE, re0, want_reissue, "REG_STAT_REISSUE", what);
    if (op == 0 && c.done && c.cpl.status == ST_SUCCESS && env.dies[die_b].count_ops(
            idn_nand_die::ARR_READ, idn_ref_model::row_of(b, 0), mark
        ) != cuts + 1)
      idn_dv_log::error($sformatf(
                        "reissue: %s: %0d array reads of the page, expected %0d",
                        what,
                        env.dies[die_b].count_ops(
                            idn_nand_die::ARR_READ, idn_ref_model::row_of(b, 0), mark
                        ),
                        cuts + 1
                        ));
    env.check_resources({"after ", what});
    idn_dv_log::info($sformatf("reissue: %s: completed %h", what, c.done ? c.cpl.status : 8'hFF));
  endtask

  virtual task body();
    if (DIES_PER_CH < 2) begin
      idn_dv_log::error("reissue: needs two dies on a channel");
      return;
    end
    one(2, 0, 1, 1, "read cut once, reissue_max 2");
    one(0, 0, 1, 0, "read cut once, reissue_max 0");
    one(2, 1, 1, 0, "program cut once");
    one(1, 0, 2, 1, "read cut twice, reissue_max 1");
    set_reissue_max(2);
    // Both dies serve reads afterwards.
    for (int unsigned d = 0; d < 2; d++) begin
      int unsigned b;
      b = next_block();
      env.preload_page(d, b, 0, T_MIN);
      env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), d);
    end
  endtask
endclass
