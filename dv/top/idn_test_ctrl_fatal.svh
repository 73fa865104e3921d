// idn_test_ctrl_fatal: fail-stop on a lost progress word (interface contract, "Fail-stop on
// a lost progress word"). Both copies of one tag's progress word (u_prog_ram and
// u_prog_copy_ram of the tag table, doc/units/frontend.rst) are made uncorrectable, two
// adjacent bits of each, right after the same write of the word (idn_dv_cmem_flip, armed
// for both RAMs at once through cmem_flip_any_q). Before it, reads of two other dies with
// a long tR are accepted and left in their array reads (the commands in flight). Expected:
// * the victim's command completes ST_CTRL_ECC; ERR_CAUSE.ctrl_fatal (ERR_CTRL_FATAL) is
//   set and the error interrupt rises; STATUS.fatal is set and stays set (read again after
//   every later step, up to the reset);
// * no descriptor is fetched after it: descriptors posted into every ring afterwards (with
//   their doorbells) are not read from host memory (the AXI model's fetch log does not
//   grow) and REG_RING_HEAD of every ring stays where it was, over 30,000 cycles;
// * the commands in flight complete with the model's status and data;
// * after a reset of the block (both resets) STATUS.fatal and ERR_CAUSE are clear, the
//   firmware programs the block again, and a smoke round (a read on every die, a program
//   and its read-back on two dies) completes exact, every tag and frame free.
// A progress word written again before it is read heals the flips (the contract allows it):
// such a round completes normally, and the test arms the next command, up to four; none
// reaching the fail-stop is an error. The descriptors posted after the fail-stop never
// complete: they leave the scoreboard and the firmware's ring state with the reset.
class idn_test_ctrl_fatal extends idn_test_ctrl_ecc;
  localparam string PATH_PROG_COPY = "u_frontend.u_tagtab.u_prog_copy_ram.u_ram";
  localparam int unsigned TRIES = 4;
  localparam int unsigned LONG_TR = 30000;
  localparam int unsigned STOP_WINDOW = 30000;

  function new(idn_env env_i);
    super.new(env_i);
    name = "ctrl_fatal";
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_ctrl_fatal t;
    t = new(env_i);
    return t;
  endfunction

  // Two adjacent bits of the tag's row in one RAM, served with the other RAM's request.
  function void arm_any(string path, int row, int bit0);
    idn_dv_cfg_pkg::cmem_flip_req_t r;
    r.path = path;
    r.row = row;
    r.at_write = 1;
    r.nbits = 2;
    r.bit0 = bit0;
    r.bit1 = bit0 + 1;
    idn_dv_cfg_pkg::cmem_flip_any_q.push_back(r);
  endfunction

  task read_status(output logic [31:0] v);
    env.apb.read(REG_STATUS, v);
  endtask

  // STATUS.fatal must read want (what: the step).
  task expect_fatal(bit want, string what);
    logic [31:0] v;
    read_status(v);
    if (v[STATUS_FATAL] !== want)
      idn_dv_log::error($sformatf("ctrl_fatal: %s: STATUS %h, fatal expected %0d", what, v, want));
  endtask

  // Reads of dies other than d with a long tR, accepted and in their array reads.
  task in_flight(int unsigned d, ref idn_cmd fl[$]);
    for (int unsigned i = 1; i <= 2 && i < NUM_DIES; i++) begin
      int unsigned o;
      int unsigned b;
      idn_cmd c;
      o = (d + i) % NUM_DIES;
      b = next_block();
      env.dies[o].t_r = LONG_TR;
      env.preload_page(o, b, 0, T_MIN);
      c = env.new_read(o, b, 0, full_mask(), T_MIN);
      env.fw.post(c, i % 4);
      fl.push_back(c);
      wait_die_op(o, idn_nand_die::ARR_READ, 100000, "in-flight read");
    end
  endtask

  // One armed command on die d: returns whether the block fail-stopped.
  task try_victim(int unsigned d, int unsigned k, ref idn_cmd fl[$], output bit stopped);
    idn_cmd c;
    int unsigned log0;
    int unsigned irq0;
    int b0;
    logic [31:0] cause;
    logic [31:0] st;
    stopped = 0;
    in_flight(d, fl);
    c = make_cmd(d, k % 2);
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    log0 = idn_dv_cfg_pkg::cmem_flip_log.size();
    irq0 = env.fw.irq_err_edges;
    b0 = int'($urandom % 7);
    arm_any(PATH_PROG, int'(c.tag), b0);
    arm_any(PATH_PROG_COPY, int'(c.tag), b0);
    env.fw.post(c, 0);
    // ST_CTRL_ECC beside the model's prediction: the fail-stop, or the prediction when the
    // word was written again before it was read. The masks and retries of a ST_CTRL_ECC
    // completion say nothing, so they are not compared on the victim.
    c.st_allowed.push_back(ST_CTRL_ECC);
    c.check_masks   = 0;
    c.check_retries = 0;
    env.fw.wait_cmd(c, 400000);
    if (idn_dv_cfg_pkg::cmem_flip_log.size() < log0 + 2) begin
      idn_dv_log::error($sformatf(
                        "ctrl_fatal: try %0d: %0d of the two copies flipped",
                        k,
                        idn_dv_cfg_pkg::cmem_flip_log.size() - log0
                        ));
      idn_dv_cfg_pkg::cmem_flip_any_q.delete();
    end
    env.apb.read(REG_ERR_CAUSE, cause);
    read_status(st);
    if (c.done && c.cpl.status == ST_CTRL_ECC) begin
      stopped = 1;
      if (!cause[ERR_CTRL_FATAL])
        idn_dv_log::error($sformatf(
                          "ctrl_fatal: ST_CTRL_ECC with ERR_CAUSE %h (no ctrl_fatal)", cause));
      if (!st[STATUS_FATAL])
        idn_dv_log::error($sformatf("ctrl_fatal: ST_CTRL_ECC with STATUS %h (fatal clear)", st));
      wait_irq(irq0, "the fail-stop");
      // The tag stays out of use until the reset.
      tags_used[c.tag] = 1;
    end else begin
      if (cause[ERR_CTRL_FATAL] || st[STATUS_FATAL])
        idn_dv_log::error($sformatf(
                          "ctrl_fatal: try %0d: %s, with ERR_CAUSE %h and STATUS %h",
                          k,
                          c.done ? $sformatf(
                              "status %h", c.cpl.status
                          ) : "not completed",
                          cause,
                          st
                          ));
      idn_dv_log::info($sformatf(
                       "ctrl_fatal: try %0d: the flipped word was not read (%s)",
                       k,
                       c.done ? $sformatf(
                           "status %h", c.cpl.status
                       ) : "pending"
                       ));
      env.fw.tag_used.delete(c.tag);
      foreach (fl[i]) env.fw.wait_cmd(fl[i], 400000);
      fl.delete();
    end
  endtask

  // The error interrupt rose since irq0 edges (within 4,000 cycles).
  task wait_irq(int unsigned irq0, string what);
    int unsigned n;
    n = 0;
    while (env.fw.irq_err_edges == irq0 && n < 4000) begin
      env.wait_cycles(10);
      n += 10;
    end
    if (env.fw.irq_err_edges == irq0)
      idn_dv_log::error($sformatf("ctrl_fatal: no error interrupt after %s", what));
  endtask

  // After the fail-stop: descriptors posted into every ring stay unfetched, the heads stay.
  task check_stopped(ref idn_cmd late[$]);
    logic [31:0] head0[4];
    logic [31:0] head1[4];
    int unsigned fetched0;
    for (int unsigned r = 0; r < 4; r++) env.apb.read(REG_RING_HEAD + 12'(4 * r), head0[r]);
    fetched0 = env.axi.fetch_log.size();
    for (int unsigned r = 0; r < 4; r++) begin
      for (int unsigned i = 0; i < 2; i++) begin
        idn_cmd c;
        int unsigned d;
        int unsigned b;
        d = (r + i) % NUM_DIES;
        b = next_block();
        env.preload_page(d, b, 0, T_MIN);
        c = env.new_read(d, b, 0, full_mask(), T_MIN);
        env.fw.post(c, r);
        late.push_back(c);
      end
    end
    env.wait_cycles(STOP_WINDOW);
    for (int unsigned r = 0; r < 4; r++) begin
      env.apb.read(REG_RING_HEAD + 12'(4 * r), head1[r]);
      if (head1[r] != head0[r])
        idn_dv_log::error($sformatf(
                          "ctrl_fatal: ring %0d head moved from %0d to %0d after the fail-stop",
                          r,
                          head0[r],
                          head1[r]
                          ));
    end
    if (env.axi.fetch_log.size() != fetched0)
      idn_dv_log::error($sformatf(
                        "ctrl_fatal: %0d descriptors fetched after the fail-stop",
                        env.axi.fetch_log.size() - fetched0
                        ));
    foreach (late[i]) begin
      if (late[i].done)
        idn_dv_log::error(
            $sformatf("ctrl_fatal: %s posted after the fail-stop completed", late[i].describe()));
    end
    expect_fatal(1, "30,000 cycles after the fail-stop");
  endtask

  // A read on every die, a program and its read-back on two dies: all exact.
  task smoke_round(string what);
    int unsigned b;
    b = next_block();
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      env.dies[d].t_r = 300;
      env.preload_page(d, b, 0, T_MAX);
      env.fw.post(env.new_read(d, b, 0, full_mask(), T_MAX), d % 4);
    end
    for (int unsigned d = 0; d < 2 && d < NUM_DIES; d++)
      env.fw.post(env.new_program(d, b, 1, T_MIN), (d + 1) % 4);
    env.fw.wait_idle(400000, what);
    for (int unsigned d = 0; d < 2 && d < NUM_DIES; d++)
      env.fw.post(env.new_read(d, b, 1, full_mask(), T_MIN), (d + 2) % 4);
    env.fw.wait_idle(400000, what);
  endtask

  virtual task body();
    idn_cmd fl[$];
    idn_cmd late[$];
    bit stopped;
    int unsigned d;
    logic [31:0] v;
    env.axi.fetch_watch = 1;
    env.axi.fetch_base  = idn_fw_driver::RING_BASE;
    env.axi.fetch_step  = idn_fw_driver::RING_STEP;
    clear_causes();
    smoke_round("in the smoke round before the flips");
    expect_fatal(0, "before the flips");
    stopped = 0;
    d = 0;
    for (int unsigned k = 0; k < TRIES && !stopped; k++) try_victim(d, k, fl, stopped);
    if (!stopped) begin
      idn_dv_log::error($sformatf("ctrl_fatal: no fail-stop in %0d armed commands", TRIES));
      return;
    end
    check_stopped(late);
    // The commands in flight run to their ends.
    foreach (fl[i]) env.fw.wait_cmd(fl[i], 400000);
    expect_fatal(1, "after the commands in flight completed");
    // The late descriptors never complete: they leave with the reset.
    env.fw.reaper_on = 0;
    env.reset_block(30);
    env.fw.reset_state();
    tags_used.delete();
    expect_fatal(0, "after the block reset");
    env.apb.read(REG_ERR_CAUSE, v);
    if (v != 0) idn_dv_log::error($sformatf("ctrl_fatal: ERR_CAUSE %h after the block reset", v));
    env.fw.configure();
    for (int unsigned k = 0; k < NUM_DIES; k++) env.fw.post(env.new_reset(k), k % 4);
    env.fw.wait_idle(200000, "after the die resets");
    smoke_round("in the smoke round after the block reset");
    expect_fatal(0, "after the smoke round");
  endtask
endclass
