// idn_test_faults: the fault campaign. For each fault kind, +FAULTS_PER_KIND rounds (default
// 2; +FAULT_KIND=<name> runs one kind); each round injects one fault on a fresh block, on a
// die and at a cycle drawn from the test's seed, with a read on another die of the same
// channel and one on another channel beside it where the kind allows. Expected statuses
// come from the reference model and the interface contract: the operation that meets a
// die fault completes TIMEOUT; other operations of its channel complete normally or
// CHAN_RESET; status FAIL completes PROGRAM_FAIL or ERASE_FAIL for the failed plane only;
// retries as the model predicts; SLVERR and DECERR on host data complete AXI_ERROR; a
// descriptor whose fetch failed completes never and is reported in REG_DESC_ERR (ring and
// index) with ERR_CAUSE bit 1; a completion write that fails once is written again, one
// that keeps failing freezes the ring with the slot in REG_CPL_ERR, never a hole; an abort
// completes ABORTED only for a command still queued, otherwise with the NAND result and
// abort_late (the faults and recovery chapter); a burst of aborts larger than the die
// scheduler's abort queue (abort_burst) completes every aborted command once, ABORTED or
// with its NAND result and abort_late. Buffer bit flips (buf_flip_single, buf_flip_double)
// flip one or two bits of one word of a read's sector in the bank RAM at the sector's
// release, before the copy to the host: a single-bit error is corrected (bytes exact,
// ST_SUCCESS, REG_STAT_BUF_ECC counts it); a double-bit error completes the read
// ST_BUF_ECC with ERR_BUF_ECC in REG_ERR_CAUSE (the faults and recovery chapter, "Double-bit
// buffer error"). Command-memory bit flips (cmem_flip_single, cmem_flip_double) flip one or
// two bits of a command's word, right after its write, in the tag table (static word or
// first copy of the progress word) or the descriptor buffer (idn_dv_cmem_flip): a single
// bit is corrected (the command as the model predicts, REG_STAT_CTRL_ECC counts it); two
// bits of the progress word leave the command as predicted (the second copy is used, the
// interface contract's "Command-memory words that stay trusted"), two of a descriptor's
// scatter-list word end it ST_CTRL_ECC with ERR_CTRL_ECC, and two of its tag field drop
// the descriptor, reported in REG_DESC_ERR with ERR_CTRL_ECC ("Command-memory check
// bits"). After each round a read of the faulted die
// must succeed, every frame must be free and no tag busy. Every abort is checked against
// the die model's array log: a command of the round that completed ABORTED ran no array
// operation on its row since it was posted, and one whose abort came before its completion
// entry was written and that did not complete ABORTED (the die executed it) carries
// abort_late. Per kind the test prints one line
//   faults: <kind> injected <n> completed_once <n> lost <n> duplicated <n> wrong_bytes <n>
//   frames_leaked <n> hangs <n> wrong_status <n> errors <n>
// (injected: faults injected, one per round, each abort of a burst counted;
// completed_once: injected commands that completed exactly once or were reported as the
// contract allows; lost: commands of the round never completed; hangs: rounds after which
// the block needed a reset to serve the faulted die; wrong_status: completions whose
// status or plane_fail the model does not allow, and the results each kind checks itself;
// errors: every error line the kind's rounds logged, whichever check wrote it), and fails
// on any non-zero count but the first two, or completed_once below injected. The kinds of
// this class are listed in fault_kinds(); idn_test_faults_load and idn_test_faults_bus add
// theirs. The test name faults_<kind> runs one kind (its own simulation, so that one kind's
// failure cannot hide the next); an unknown kind fails.
class idn_test_faults extends idn_test_base;
  typedef struct {
    int unsigned injected;
    int unsigned completed_once;
    int unsigned lost;
    int unsigned duplicated;
    longint unsigned wrong_bytes;
    int unsigned frames_leaked;
    int unsigned hangs;
    int unsigned wrong_status;
    int unsigned errors;
  } tally_t;

  // An abort written through REG_ABORT: the command and the host cycles (AXI model) around
  // the register write.
  typedef struct {
    idn_cmd          c;
    longint unsigned t0;
    longint unsigned t1;
  } abort_rec_t;

  // Host cycles after the abort's register write by which the abort has reached the front
  // end (APB transfer, the register file's clock-domain crossing, the abort queue): a
  // completion entry first addressed later than this was not yet written when the abort
  // came, so the command completes ABORTED or with abort_late.
  localparam int unsigned ABORT_SETTLE = 200;

  int unsigned per_kind = 2;
  string only_kind = "";
  int unsigned round_bound = 120000;
  int unsigned blk_next = 100;
  idn_cmd round_cmds[$];
  int unsigned round_marks[$];  // die array-log length of each command when it was posted
  abort_rec_t round_aborts[$];
  idn_cmd victims[$];
  int unsigned reported;  // victims reported through a register instead of a completion
  bit need_reset;  // the round left the block in a state only a reset clears
  int unsigned snap_unexpected;
  longint unsigned snap_bad_bytes;
  int unsigned snap_bad_status;
  int unsigned round_wrong;  // wrong results of the round found by the kind itself
  int unsigned round_injected;  // faults injected in the round (aborts of a burst)
  int unsigned snap_errors;  // error lines logged before the round
  idn_cmd silent_victim;  // die_silent_status: the command on the silenced die
  int unsigned silenced0;  // the die's silenced count before it
  int unsigned n_round;
  int unsigned reset_which;  // reset_pins: 0 both resets, 1 rst_ni alone, 2 hrst_ni alone

  function new(idn_env env_i);
    super.new(env_i, "faults");
  endfunction

  virtual function void setup();
    super.setup();
    // One round per kind in datacenter (CI), where a round takes about a minute.
    if (CFG_NAME == "datacenter") per_kind = 1;
    void'($value$plusargs("FAULTS_PER_KIND=%d", per_kind));
    void'($value$plusargs("FAULT_KIND=%s", only_kind));
    env.fw.suspend_en = 1;
    env.set_suspend_opcodes(8'h61, 8'hD2);
    env.set_die_times(300, 1500, 2000);
    env.fw.timeout_read = 8000;
    env.fw.timeout_prog = 16000;
    env.fw.timeout_erase = 16000;
    env.fw.timeout_misc = 16000;
    env.sb.check_plane_fail = 1;
    env.max_cycles = 64'd200000 + 64'd60000 * per_kind * 40;
    drain_cycles = 200000;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Helpers.
  // ---------------------------------------------------------------------------------------
  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    if (blk_next + 4 >= CFG.blocks_per_die) blk_next = 100;
    return b;
  endfunction

  function int unsigned pick_die();
    return (n_round * 3 + $urandom % NUM_DIES) % NUM_DIES;
  endfunction

  task post(idn_cmd c, int unsigned ring, bit victim = 0, bit doorbell = 1);
    round_marks.push_back((c.die < NUM_DIES) ? env.dies[c.die].arr_log.size() : 0);
    env.fw.post(c, ring, doorbell);
    round_cmds.push_back(c);
    if (victim) victims.push_back(c);
  endtask

  // Abort of c by tag, with the host cycles of the register write for the abort checks.
  task abort_cmd(idn_cmd c);
    abort_rec_t r;
    r.c = c;
    r.t0 = env.axi.cycle;
    c.abort_asked = 1;
    env.apb.write(REG_ABORT, c.tag);
    r.t1 = env.axi.cycle;
    round_aborts.push_back(r);
  endtask

  // A round's command that completed ABORTED ran no array operation on its row of its die
  // since it was posted (the die model's array log); a command whose abort came before its
  // completion entry was written, and that did not complete ABORTED, was executed by its
  // die: it carries its NAND result with abort_late (faults and recovery chapter, "Abort by
  // tag"). A die taken offline executes nothing: ST_DIE_OFFLINE carries no abort_late.
  function void check_aborts();
    foreach (round_cmds[i]) begin
      idn_cmd c;
      c = round_cmds[i];
      if (!c.done || c.die >= NUM_DIES || c.exp_rejected) continue;
      if (c.cpl.status == ST_ABORTED && env.dies[c.die].touched(
              idn_ref_model::row_of(c.block, c.page), round_marks[i]
          )) begin
        round_wrong++;
        idn_dv_log::error($sformatf(
                          "faults: %s: completed ABORTED, but its die ran %s on it",
                          c.describe(),
                          env.dies[c.die].block_ops(
                              c.block, round_marks[i]
                          )
                          ));
      end
    end
    foreach (round_aborts[i]) begin
      idn_cmd c;
      longint unsigned at;
      bit found;
      c = round_aborts[i].c;
      if (!c.done || c.exp_rejected) continue;
      if (c.cpl.status == ST_ABORTED || c.cpl.status == ST_DIE_OFFLINE) continue;
      at = env.mem.cpl_issue_cycle(c.ring, c.index, c.tag, found);
      if (!found || at <= round_aborts[i].t1 + ABORT_SETTLE) continue;
      if (c.cpl.abort_late !== 1'b1) begin
        round_wrong++;
        idn_dv_log::error($sformatf(
                          "faults: %s: status %h without abort_late (%s %0d..%0d, %s %0d)",
                          c.describe(),
                          c.cpl.status,
                          "abort at host cycles",
                          round_aborts[i].t0,
                          round_aborts[i].t1,
                          "completion written from",
                          at
                          ));
      end
    end
  endfunction

  // A read on another die of the victim's channel (may be ended by a channel reset) and one
  // on another channel.
  task background(int unsigned d);
    int unsigned same;
    int unsigned other;
    int unsigned blk;
    idn_cmd c;
    blk = next_block();
    if (DIES_PER_CH > 1) begin
      same = (d / DIES_PER_CH) * DIES_PER_CH + (d + 1) % DIES_PER_CH;
      env.preload_page(same, blk, 0, T_MIN);
      c = env.new_read(same, blk, 0, full_mask(), T_MIN);
      post(c, 2);
      c.st_allowed.push_back(ST_CHAN_RESET);
    end
    if (NUM_CH > 1) begin
      other = (d + DIES_PER_CH) % NUM_DIES;
      env.preload_page(other, blk, 1, T_MAX);
      post(env.new_read(other, blk, 1, full_mask(), T_MAX), 3);
    end
  endtask

  function void only_status(idn_cmd c, byte unsigned st);
    c.st_allowed.delete();
    c.st_allowed.push_back(st);
    c.check_masks   = 0;
    c.check_counts  = 0;
    c.check_retries = 0;
  endfunction

  task wait_until_die(int unsigned d, idn_nand_die::arr_op_e op, int unsigned bound);
    int unsigned n;
    n = 0;
    while (env.dies[d].arr_op != op && n < bound) begin
      env.wait_cycles(1);
      n++;
    end
  endtask

  function bit round_done();
    foreach (round_cmds[i]) if (!round_cmds[i].done) return 0;
    return 1;
  endfunction

  task wait_round(int unsigned bound);
    int unsigned n;
    n = 0;
    env.fw.ring_owed_doorbells();
    while (!round_done() && n < bound) begin
      env.wait_cycles(16);
      n += 16;
    end
  endtask

  // The block's reset pins: both (reset_which 0), or the core reset rst_ni (1) or the host
  // reset hrst_ni (2) alone, each of which resets both of the block's clock domains (faults
  // and recovery chapter, "Reset under traffic"); the bench resets the AXI and PHY models
  // with either (idn_tb_top).
  // A reset clears every error cause, and nothing sets one in the ten core cycles after
  // its release, so the error interrupt line must not rise from the reset's assertion to
  // the end of those cycles (the interrupt register of the core domain and the host
  // domain's synchronizer leave reset at different clock edges: a register that left
  // reset high would show as a pulse on the line).
  task reset_pins();
    int unsigned hold;
    int unsigned err_edges0;
    err_edges0 = env.fw.irq_err_edges;
    if (reset_which == 0) begin
      env.reset_block(30);
    end else begin
      hold = 1 + $urandom % 40;
      if (reset_which == 1) env.cr_vif.rst_n <= 1'b0;
      else env.cr_vif.hrst_n <= 1'b0;
      repeat (hold) @(negedge env.cr_vif.clk);
      if (reset_which == 1) env.cr_vif.rst_n <= 1'b1;
      else begin
        @(negedge env.cr_vif.hclk);
        env.cr_vif.hrst_n <= 1'b1;
      end
      repeat (10) @(negedge env.cr_vif.clk);
    end
    if (env.fw.irq_err_edges != err_edges0) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: reset (pins %0d): the error interrupt rose %0d times %s",
                        reset_which,
                        env.fw.irq_err_edges - err_edges0,
                        "during the reset or in the ten cycles after its release"
                        ));
    end
  endtask

  // Reset of the block and the dies, as after reset under traffic: the firmware forgets
  // what was in flight, programs the registers again and resets every die by descriptor.
  task reset_all();
    env.fw.reaper_on = 0;
    reset_pins();
    foreach (env.dies[i]) env.dies[i].hard_reset();
    env.model.stuck.delete();
    foreach (round_cmds[i]) begin
      if (!round_cmds[i].done && round_cmds[i].opcode == DESC_OP_PROGRAM)
        env.model.forget_page(round_cmds[i].die, idn_ref_model::row_of(
                              round_cmds[i].block, round_cmds[i].page));
    end
    env.axi.clear_error_ranges();
    env.axi.r_hold = 0;
    env.fw.reset_state();
    env.fw.configure();
    for (int unsigned d = 0; d < NUM_DIES; d++) env.fw.post(env.new_reset(d), d % 4);
    env.fw.wait_idle(100000, "after the die resets of a fault round");
  endtask

  // End of a round: count, check the faulted die serves a read, count leaked frames.
  task finish_round(int unsigned d, ref tally_t t);
    int unsigned lost;
    bit hang;
    wait_round(round_bound);
    lost = 0;
    foreach (round_cmds[i]) if (!round_cmds[i].done) lost++;
    // A read that succeeded on a die armed to go silent must not have read a status byte
    // from it (the die then stays armed: disarmed here, the fault never fired).
    if (silent_victim != null) begin
      if (silent_victim.done && silent_victim.cpl.status != ST_TIMEOUT &&
          env.dies[silent_victim.die].n_silenced != silenced0) begin
        round_wrong++;
        idn_dv_log::error($sformatf(
                          "faults: %s: completed %h after its die went silent",
                          silent_victim.describe(),
                          silent_victim.cpl.status
                          ));
      end
      env.dies[silent_victim.die].silent_status_next = 0;
      silent_victim = null;
    end
    foreach (victims[i]) if (victims[i].done) t.completed_once++;
    check_aborts();
    // A victim reported through a register (descriptor fetch, frozen completion ring) is
    // marked done by its kind: counted once above.
    t.lost += lost;
    hang = (lost != 0);
    env.axi.clear_error_ranges();
    if (!hang && !need_reset) begin
      idn_cmd probe;
      int unsigned blk;
      blk = next_block();
      env.preload_page(d, blk, 0, T_MIN);
      probe = env.new_read(d, blk, 0, full_mask(), T_MIN);
      env.fw.post(probe, 0);
      env.fw.wait_cmd(probe, round_bound);
      if (!probe.done) begin
        hang = 1;
        round_cmds.push_back(probe);
      end
    end
    if (!hang && !need_reset) begin
      env.check_resources($sformatf("after fault round %0d", n_round));
      t.frames_leaked += env.frames_leaked();
    end
    if (hang) t.hangs++;
    t.duplicated += env.sb.n_unexpected - snap_unexpected;
    t.wrong_bytes += env.sb.n_bad_bytes - snap_bad_bytes;
    t.wrong_status += env.sb.n_bad_status - snap_bad_status + round_wrong;
    round_wrong = 0;
    if (hang) begin
      foreach (round_cmds[i]) begin
        if (!round_cmds[i].done) begin
          idn_dv_log::error($sformatf(
                            "faults: round %0d: %s lost", n_round, round_cmds[i].describe()));
        end
      end
    end
    if (hang || need_reset) reset_all();
    round_cmds.delete();
    round_marks.delete();
    round_aborts.delete();
    victims.delete();
    reported   = 0;
    need_reset = 0;
    // Every error line of the round, whichever check logged it, in the kind's tally.
    t.errors += idn_dv_log::errors - snap_errors;
  endtask

  // ---------------------------------------------------------------------------------------
  // Fault kinds. Each posts its commands, injects its fault and leaves the rest to
  // finish_round; it returns the die whose recovery is checked.
  // ---------------------------------------------------------------------------------------
  task k_die(string kind, int unsigned k, output int unsigned d);
    idn_cmd c;
    int unsigned blk;
    d   = pick_die();
    blk = next_block();
    env.preload_page(d, blk, 0, T_MIN);
    background(d);
    case (kind)
      "die_stuck_busy": env.inject_stuck(d);
      "die_silent_status": env.inject_silent_status(d);
      default: env.inject_stop_dout(d, 1 + $urandom % (PAGE_BYTES / 2));
    endcase
    if (kind == "die_stop_data_out" || k % 3 == 0) c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    else if (k % 3 == 1) c = env.new_program(d, blk, 1, T_MIN);
    else c = env.new_erase(d, blk + 2);
    post(c, 0, 1);
    if (c.opcode == DESC_OP_PROGRAM) env.model.forget_page(d, idn_ref_model::row_of(blk, 1));
    if (kind == "die_silent_status") begin
      silent_victim = c;
      silenced0 = env.dies[d].n_silenced;
    end
  endtask

  task k_status_fail(string kind, int unsigned k, output int unsigned d);
    int unsigned blk;
    int unsigned plane;
    d   = pick_die();
    blk = next_block();
    background(d);
    plane = (kind == "program_fail_plane1") ? 1 : (kind == "program_fail_plane0") ? 0 : k % 2;
    if (kind == "erase_fail") begin
      env.inject_erase_fail(d, blk + plane);
      post(env.new_erase(d, blk), 0, plane == 0);
      post(env.new_erase(d, blk + 1), 0, plane == 1);
    end else begin
      env.inject_prog_fail(d, idn_ref_model::row_of(blk + plane, 0));
      post(env.new_program(d, blk, 0, T_MIN), 0, plane == 0);
      post(env.new_program(d, blk + 1, 0, T_MIN), 0, plane == 1);
    end
  endtask

  task k_retry(string kind, int unsigned k, output int unsigned d);
    int unsigned blk;
    int unsigned s;
    int unsigned reads;
    int unsigned t;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    t   = (k % 2) ? T_MAX : T_MIN;
    s   = $urandom % PAGE_SECTORS;
    env.preload_page(d, blk, 0, t);
    reads = (kind == "retry_exhausted") ? 0 : 1 + k % 3;
    env.inject_random(d, idn_ref_model::row_of(blk, 0), s, t, t + 1, 0, reads);
    background(d);
    if (kind == "retry_exhausted") c = env.new_read(d, blk, 0, full_mask(), t, 0, 1 + k % 3);
    else if (kind == "slverr_during_retry") c = env.new_read(d, blk, 0, full_mask(), t, 0, 3);
    else c = env.new_read(d, blk, 0, full_mask(), t, 0, reads + k % 2);
    if (kind == "slverr_during_retry") begin
      for (int unsigned i = 0; i < c.seg_count; i++)
      env.axi.add_error_range(c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], AXI_RESP_SLVERR, 0, 1);
      c.expect_axi_error = 1;
    end
    post(c, 0, 1);
  endtask

  task k_axi_data(string kind, output int unsigned d);
    int unsigned blk;
    logic [1:0] resp;
    bit on_read;
    idn_cmd c;
    d = pick_die();
    blk = next_block();
    resp = (kind.substr(kind.len() - 6, kind.len() - 1) == "slverr") ? AXI_RESP_SLVERR :
        AXI_RESP_DECERR;
    on_read = (kind.substr(0, 13) == "axi_data_read_");
    background(d);
    if (on_read) begin
      c = env.new_program(d, blk, 0, T_MIN);
      env.model.forget_page(d, idn_ref_model::row_of(blk, 0));
    end else begin
      env.preload_page(d, blk, 0, T_MIN);
      c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    end
    for (int unsigned i = 0; i < c.seg_count; i++)
      env.axi.add_error_range(c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], resp, on_read, !on_read);
    c.expect_axi_error = 1;
    post(c, 0, 1);
  endtask

  task wait_cause(int unsigned bitn, int unsigned bound, output bit seen);
    logic [31:0] v;
    int unsigned n;
    n = 0;
    v = 0;
    while (!v[bitn] && n < bound) begin
      env.wait_cycles(400);
      env.apb.read(REG_ERR_CAUSE, v);
      n += 400;
    end
    seen = v[bitn];
    if (seen) env.apb.write(REG_ERR_CAUSE, 1 << bitn);
  endtask

  task k_axi_desc(string kind, output int unsigned d);
    int unsigned blk;
    longint unsigned a;
    logic [1:0] resp;
    idn_cmd c;
    bit seen;
    d = pick_die();
    blk = next_block();
    resp = (kind == "axi_desc_slverr") ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    env.preload_page(d, blk, 0, T_MIN);
    c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    a = env.fw.ring_base(1) + DESC_BYTES * env.fw.ring_tail[1];
    env.axi.add_error_range(a, a + DESC_BYTES, resp, 1, 0);
    post(c, 1, 1);
    // The descriptor's tag is not known to the block: no completion may come for it.
    only_status(c, ST_AXI_ERROR);
    c.st_allowed.delete();
    wait_round(round_bound / 2);
    if (!c.done) begin
      logic [31:0] v;
      wait_cause(ERR_DESC_AXI, 4000, seen);
      env.apb.read(REG_DESC_ERR, v);
      if (seen && v[1:0] == 2'(c.ring) && v[31:16] == 16'(c.index)) begin
        reported++;
        env.sb.pending.delete(idn_scoreboard::key(c.ring, c.index, c.tag));
        env.fw.tag_used.delete(c.tag);
        env.model.release_tag(c.tag);
        if (env.fw.ring_out[c.ring] > 0) env.fw.ring_out[c.ring]--;
        c.done = 1;  // dropped and reported; the ring head moved past it
      end
    end
  endtask

  // Even rounds: one error response (the block writes the slot again and the completion
  // arrives). Odd rounds: every write of the slot fails (the ring freezes with the slot in
  // REG_CPL_ERR; the block is then reset).
  task k_axi_cpl(string kind, int unsigned k, output int unsigned d);
    int unsigned blk;
    int unsigned slot;
    int unsigned errs;
    longint unsigned a;
    logic [1:0] resp;
    idn_cmd c;
    int unsigned n;
    d = pick_die();
    blk = next_block();
    resp = (kind == "axi_cpl_write_slverr") ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    env.preload_page(d, blk, 0, T_MIN);
    c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    slot = env.fw.cpl_head;
    a = idn_fw_driver::CPL_BASE + CPL_BYTES * slot;
    errs = env.axi.slverr_count + env.axi.decerr_count;
    env.axi.add_error_range(a, a + CPL_BYTES, resp, 0, 1);
    post(c, 2, 1);
    n = 0;
    while (env.axi.slverr_count + env.axi.decerr_count == errs && n < round_bound) begin
      env.wait_cycles(4);
      n += 4;
    end
    if (k % 2 == 0) env.axi.clear_error_ranges();
    wait_round(round_bound / 2);
    if (!c.done && k % 2 == 1) begin
      logic [31:0] v;
      bit seen;
      wait_cause(ERR_CPL_AXI, 4000, seen);
      env.apb.read(REG_CPL_ERR, v);
      if (seen && v[15:0] == 16'(slot)) begin
        reported++;
        env.sb.pending.delete(idn_scoreboard::key(c.ring, c.index, c.tag));
        c.done = 1;
        need_reset = 1;  // the completion ring is frozen
      end
    end
  endtask

  task k_abort(string kind, output int unsigned d);
    int unsigned blk;
    idn_cmd c;
    idn_cmd slow;
    int unsigned t_r_save;
    d = pick_die();
    blk = next_block();
    t_r_save = env.dies[d].t_r;
    env.preload_page(d, blk, 0, T_MIN);
    env.preload_page(d, blk, 1, T_MIN);
    if (kind == "abort_program_late" || kind == "abort_erase_late") begin
      if (kind == "abort_program_late") c = env.new_program(d, blk, 2, T_MIN);
      else c = env.new_erase(d, blk + 2);
      c.note = "late abort";
      post(c, 0, 1);
      wait_until_die(
          d, (kind == "abort_program_late") ? idn_nand_die::ARR_PROG : idn_nand_die::ARR_ERASE,
          round_bound);
      env.wait_cycles($urandom % 1000);
      abort_cmd(c);
      return;
    end
    env.dies[d].t_r = 4000;
    if (kind == "abort_queued") begin
      slow = env.new_read(d, blk, 1, full_mask(), T_MIN);
      post(slow, 1);
    end
    c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    post(c, 0, 1);
    if (kind == "abort_queued") c.st_allowed.push_back(ST_ABORTED);
    c.note = "late abort";  // a completion other than ABORTED must carry abort_late
    case (kind)
      "abort_queued": env.wait_cycles($urandom % 3000);
      "abort_in_array": begin
        wait_until_die(d, idn_nand_die::ARR_READ, round_bound);
        env.wait_cycles($urandom % 3900);
      end
      "abort_data_out": begin
        int unsigned col;
        int unsigned n;
        col = 1 + $urandom % sector_col(PAGE_SECTORS - 1, T_MIN);
        wait_until_die(d, idn_nand_die::ARR_READ, round_bound);
        n = 0;
        while ((env.dies[d].arr_op == idn_nand_die::ARR_READ || env.dies[d].col < col) &&
               n < round_bound) begin
          env.wait_cycles(1);
          n++;
        end
      end
      default: begin  // in the codec or the DMA: after the last data-out byte
        int unsigned n;
        wait_until_die(d, idn_nand_die::ARR_READ, round_bound);
        n = 0;
        while ((env.dies[d].arr_op == idn_nand_die::ARR_READ || env.dies[d].col < sector_col(
            PAGE_SECTORS - 1, T_MIN
        ) + 8) && n < round_bound) begin
          env.wait_cycles(1);
          n++;
        end
        env.wait_cycles($urandom % 300);
      end
    endcase
    abort_cmd(c);
    env.cov.sample_event(idn_coverage::EV_ABORT);
    env.wait_cycles(100);
    env.dies[d].t_r = t_r_save;
  endtask

  task k_reset_traffic(output int unsigned d);
    int unsigned blk;
    idn_cmd after[$];
    d   = pick_die();
    blk = next_block();
    for (int unsigned i = 0; i < 3; i++) begin
      int unsigned di;
      di = (d + i) % NUM_DIES;
      env.preload_page(di, blk, 0, T_MIN);
      env.fw.post(env.new_read(di, blk, 0, full_mask(), T_MIN), i % 4);
      env.fw.post(env.new_program(di, blk + 2, 0, T_MIN), (i + 1) % 4);
      env.model.forget_page(di, idn_ref_model::row_of(blk + 2, 0));
    end
    env.wait_cycles(200 + $urandom % 4000);
    reset_all();
    env.cov.sample_event(idn_coverage::EV_RESET_TRAFFIC);
    for (int unsigned i = 0; i < 3; i++) begin
      idn_cmd c;
      int unsigned di;
      di = (d + i) % NUM_DIES;
      c  = env.new_read(di, blk, 0, full_mask(), T_MIN);
      post(c, i % 4, i == 0);
      after.push_back(c);
    end
  endtask

  task k_suspend_timeout(output int unsigned d);
    int unsigned blk;
    idn_cmd p;
    idn_cmd r;
    longint unsigned start;
    int unsigned tmo;
    int unsigned t_prog_save;
    d = pick_die();
    blk = next_block();
    tmo = 3000;
    t_prog_save = env.dies[d].t_prog;
    env.dies[d].t_prog = 30000;
    env.apb.write(REG_TIMEOUT_PROG, tmo);
    env.preload_page(d, blk + 1, 0, T_MIN);
    p = env.new_program(d, blk, 0, T_MIN);
    p.expect_timeout_or_ok = 1;
    post(p, 0, 1);
    p.st_allowed.push_back(ST_CHAN_RESET);
    wait_until_die(d, idn_nand_die::ARR_PROG, round_bound);
    start = env.dies[d].now;
    while (env.dies[d].now < start + tmo - 300 + $urandom % 300) env.wait_cycles(1);
    r = env.new_read(d, blk + 1, 0, full_mask(), T_MIN);
    r.expect_timeout_or_ok = 1;
    post(r, 1);
    r.st_allowed.push_back(ST_CHAN_RESET);
    wait_round(round_bound);
    env.apb.write(REG_TIMEOUT_PROG, env.fw.timeout_prog);
    env.dies[d].t_prog = t_prog_save;
  endtask

  // More aborts at once than the die scheduler's abort queue holds (four): reads queued at
  // slow dies, then an abort of every one as fast as the register port takes them, in a
  // random order. The front end must hold the aborts it cannot pass on; each command ends
  // once, ABORTED or with its NAND result and abort_late.
  task k_abort_burst(output int unsigned d);
    int unsigned blk;
    int unsigned n;
    int unsigned ndies;
    idn_cmd cmds[$];
    int unsigned t_r_save[NUM_DIES];
    d = pick_die();
    blk = next_block();
    n = (NUM_TAGS >= 32) ? 16 : NUM_TAGS - 4;
    round_injected = n;
    ndies = (NUM_DIES < 4) ? NUM_DIES : 4;
    for (int unsigned i = 0; i < NUM_DIES; i++) t_r_save[i] = env.dies[i].t_r;
    for (int unsigned i = 0; i < ndies; i++) env.dies[(d+i)%NUM_DIES].t_r = 4000;
    for (int unsigned i = 0; i < n; i++) begin
      idn_cmd c;
      int unsigned di;
      di = (d + i % ndies) % NUM_DIES;
      env.preload_page(di, blk, i / ndies, T_MIN);
      c = env.new_read(di, blk, i / ndies, full_mask(), T_MIN);
      c.note = "late abort";
      post(c, i % 4, 1);
      c.st_allowed.push_back(ST_ABORTED);  // after the model's prediction at posting
      cmds.push_back(c);
    end
    env.fw.ring_owed_doorbells();
    env.wait_cycles(200 + $urandom % 400);
    cmds.shuffle();
    foreach (cmds[i]) abort_cmd(cmds[i]);
    env.cov.sample_event(idn_coverage::EV_ABORT);
    env.cov.sample_event(idn_coverage::EV_ABORT_BURST);
    wait_round(round_bound);
    for (int unsigned i = 0; i < NUM_DIES; i++) env.dies[i].t_r = t_r_save[i];
  endtask

  // One or two bits of one data word of a read's sector flipped in the bank RAM at the
  // sector's release (idn_dv_rel_probe, idn_dv_buf_flip).
  task k_buf_flip(string kind, output int unsigned d);
    int unsigned blk;
    int unsigned s;
    int unsigned n0;
    bit two;
    logic [31:0] cnt0;
    logic [31:0] cnt1;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    two = (kind == "buf_flip_double");
    s   = $urandom % PAGE_SECTORS;
    env.preload_page(d, blk, 0, T_MIN);
    background(d);
    c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    env.apb.read(REG_STAT_BUF_ECC, cnt0);
    n0 = idn_dv_cfg_pkg::flips_done;
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    idn_dv_cfg_pkg::flip_tag    = c.tag;
    idn_dv_cfg_pkg::flip_sector = s;
    idn_dv_cfg_pkg::flip_bits   = two ? 2 : 1;
    idn_dv_cfg_pkg::flip_word   = $urandom % (SECTOR_BYTES / idn_cfg_pkg::buf_word_bytes(CFG));
    idn_dv_cfg_pkg::flip_armed  = 1;
    post(c, 0, 1);
    // After the model's prediction at posting.
    if (two) only_status(c, ST_BUF_ECC);
    wait_round(round_bound);
    idn_dv_cfg_pkg::flip_armed = 0;
    if (idn_dv_cfg_pkg::flips_done == n0) begin
      round_wrong++;
      idn_dv_log::error(
          $sformatf(
          "faults: %s: %s: no bit was flipped (release or bank RAM not found)", kind, c.describe()
          ));
    end else begin
      env.cov.sample_event(two ? idn_coverage::EV_BUF_FLIP_2 : idn_coverage::EV_BUF_FLIP_1);
    end
    if (!c.done) return;
    if (two) begin
      bit seen;
      wait_cause(ERR_BUF_ECC, 4000, seen);
      if (!seen) begin
        round_wrong++;
        idn_dv_log::error($sformatf("faults: %s: %s: ERR_BUF_ECC not set", kind, c.describe()));
      end
    end else begin
      env.apb.read(REG_STAT_BUF_ECC, cnt1);
      if (cnt1 == cnt0) begin
        round_wrong++;
        idn_dv_log::error(
            $sformatf(
            "faults: %s: %s: REG_STAT_BUF_ECC did not count the corrected word", kind, c.describe()
            ));
      end
    end
  endtask

  // Storage instances of the command memories (doc/units/frontend.rst), the descriptor
  // buffer's tag field and the first bit of its scatter-list word.
  localparam string CMEM_STATIC = "u_frontend.u_tagtab.u_static_ram.u_ram";
  localparam string CMEM_PROG = "u_frontend.u_tagtab.u_prog_ram.u_ram";
  localparam string CMEM_STAGE = "u_frontend.u_fetch.u_stage_ram.u_ram";
  localparam int CMEM_STAGE_TAG_LO = 16;
  localparam int CMEM_STAGE_SEG_LO = 128;

  function void arm_cmem_flip(string path, int row, int unsigned nbits, int bit0 = -1,
                              int bit1 = -1);
    idn_dv_cfg_pkg::cmem_flip_req_t r;
    r.path = path;
    r.row = row;
    r.at_write = 1;
    r.nbits = nbits;
    r.bit0 = bit0;
    r.bit1 = bit1;
    idn_dv_cfg_pkg::cmem_flip_q.push_back(r);
  endfunction

  // Round k: target k mod 3 (single: static word, progress word, descriptor word; double:
  // progress word, descriptor scatter-list word, descriptor tag field), on a read or a
  // program by k.
  task k_cmem_flip(string kind, int unsigned k, output int unsigned d);
    int unsigned blk;
    int unsigned target;
    int unsigned log0;
    int unsigned n;
    bit two;
    bit seen;
    logic [31:0] fix0;
    logic [31:0] v;
    idn_cmd c;
    d = pick_die();
    blk = next_block();
    two = (kind == "cmem_flip_double");
    target = k % 3;
    env.apb.read(REG_STAT_CTRL_ECC, fix0);
    env.apb.write(REG_ERR_CAUSE, 1 << ERR_CTRL_ECC);
    if ((k / 3) % 2 == 0) begin
      env.preload_page(d, blk, 0, T_MIN);
      c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    end else begin
      c = env.new_program(d, blk, 1, T_MIN);
    end
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    log0 = idn_dv_cfg_pkg::cmem_flip_log.size();
    if (!two) begin
      case (target)
        0: arm_cmem_flip(CMEM_STATIC, int'(c.tag), 1);
        1: arm_cmem_flip(CMEM_PROG, int'(c.tag), 1);
        default: arm_cmem_flip(CMEM_STAGE, -1, 1);
      endcase
    end else begin
      int b0;
      case (target)
        0: begin
          b0 = int'($urandom % 7);
          arm_cmem_flip(CMEM_PROG, int'(c.tag), 2, b0, b0 + 1);
        end
        1: begin
          b0 = CMEM_STAGE_SEG_LO + int'($urandom % 200);
          arm_cmem_flip(CMEM_STAGE, -1, 2, b0, b0 + 1);
          c.expect_ctrl_ecc = 1;
        end
        default: begin
          b0 = CMEM_STAGE_TAG_LO + int'($urandom % 7);
          arm_cmem_flip(CMEM_STAGE, -1, 2, b0, b0 + 1);
        end
      endcase
    end
    post(c, 0, 1);
    // A flip of the next descriptor-buffer write must meet this descriptor alone: the
    // reads beside it are posted once it is applied.
    n = 0;
    while (idn_dv_cfg_pkg::cmem_flip_log.size() == log0 && n < 200000) begin
      env.wait_cycles(1);
      n++;
    end
    if (idn_dv_cfg_pkg::cmem_flip_log.size() == log0) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: %s: %s: no bit was flipped (path %s not found or never written)",
                        kind,
                        c.describe(),
                        idn_dv_cfg_pkg::cmem_flip_q.size() != 0 ?
                            idn_dv_cfg_pkg::cmem_flip_q[0].path : "?"
                        ));
      idn_dv_cfg_pkg::cmem_flip_q.delete();
    end
    background(d);
    if (two && target == 2) begin
      // The descriptor is dropped: no completion may come for it.
      only_status(c, ST_CTRL_ECC);
      c.st_allowed.delete();
      wait_round(round_bound / 2);
      if (!c.done) begin
        wait_cause(ERR_CTRL_ECC, 4000, seen);
        env.apb.read(REG_DESC_ERR, v);
        if (seen && v[1:0] == 2'(c.ring) && v[31:16] == 16'(c.index)) begin
          reported++;
          env.sb.pending.delete(idn_scoreboard::key(c.ring, c.index, c.tag));
          env.fw.tag_used.delete(c.tag);
          env.model.release_tag(c.tag);
          if (env.fw.ring_out[c.ring] > 0) env.fw.ring_out[c.ring]--;
          c.done = 1;  // dropped and reported; the ring head moved past it
        end else begin
          round_wrong++;
          idn_dv_log::error($sformatf(
                            "faults: %s: %s: dropped without its report (%s, REG_DESC_ERR %h)",
                            kind,
                            c.describe(),
                            seen ? "ERR_CTRL_ECC set" : "no ERR_CTRL_ECC",
                            v
                            ));
        end
      end
      return;
    end
    wait_round(round_bound);
    env.fw.tag_used.delete(c.tag);
    if (!c.done) return;
    if (two && target == 1) begin
      wait_cause(ERR_CTRL_ECC, 4000, seen);
      if (!seen) begin
        round_wrong++;
        idn_dv_log::error($sformatf("faults: %s: %s: ERR_CTRL_ECC not set", kind, c.describe()));
      end
    end else if (target != 1 || two) begin
      // A corrected (or replaced) word is counted; a single-bit flip of the progress word
      // may be overwritten before it is read, so it is not required to count.
      env.apb.read(REG_STAT_CTRL_ECC, v);
      if (v == fix0) begin
        round_wrong++;
        idn_dv_log::error(
            $sformatf(
            "faults: %s: %s: REG_STAT_CTRL_ECC did not count the flipped word", kind, c.describe()
            ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // The kinds of this class, in campaign order; a derived class appends its own.
  virtual function void fault_kinds(ref string kinds[$]);
    kinds = '{
        "die_stuck_busy",
        "die_silent_status",
        "die_stop_data_out",
        "program_fail_plane0",
        "program_fail_plane1",
        "erase_fail",
        "retry_corrected",
        "retry_exhausted",
        "axi_desc_slverr",
        "axi_desc_decerr",
        "axi_data_read_slverr",
        "axi_data_read_decerr",
        "axi_data_write_slverr",
        "axi_data_write_decerr",
        "axi_cpl_write_slverr",
        "axi_cpl_write_decerr",
        "slverr_during_retry",
        "abort_queued",
        "abort_in_array",
        "abort_data_out",
        "abort_codec_dma",
        "abort_program_late",
        "abort_erase_late",
        "reset_traffic",
        "suspend_timeout",
        "abort_burst",
        "buf_flip_single",
        "buf_flip_double",
        "cmem_flip_single",
        "cmem_flip_double"
    };
  endfunction

  // One round of kind (round k of the kind); d: the die whose recovery is checked.
  virtual task run_kind(string kind, int unsigned k, output int unsigned d);
    if (kind.substr(0, 3) == "die_") k_die(kind, k, d);
    else if (kind.substr(0, 7) == "program_" || kind == "erase_fail") k_status_fail(kind, k, d);
    else if (kind.substr(0, 5) == "retry_" || kind == "slverr_during_retry") k_retry(kind, k, d);
    else if (kind.substr(0, 8) == "axi_data_") k_axi_data(kind, d);
    else if (kind.substr(0, 8) == "axi_desc_") k_axi_desc(kind, d);
    else if (kind.substr(0, 7) == "axi_cpl_") k_axi_cpl(kind, k, d);
    else if (kind == "abort_burst") k_abort_burst(d);
    else if (kind.substr(0, 5) == "abort_") k_abort(kind, d);
    else if (kind.substr(0, 8) == "buf_flip_") k_buf_flip(kind, d);
    else if (kind.substr(0, 9) == "cmem_flip_") k_cmem_flip(kind, k, d);
    else if (kind == "reset_traffic") k_reset_traffic(d);
    else k_suspend_timeout(d);
  endtask

  virtual task body();
    string kinds[$];
    fault_kinds(kinds);
    if (only_kind.len() != 0) begin
      bit known;
      known = 0;
      foreach (kinds[ki]) if (kinds[ki] == only_kind) known = 1;
      if (!known) idn_dv_log::error($sformatf("faults: unknown fault kind %s", only_kind));
    end
    foreach (kinds[ki]) begin
      tally_t t;
      if (only_kind.len() != 0 && only_kind != kinds[ki]) continue;
      t = '{default: 0};
      for (int unsigned k = 0; k < per_kind; k++) begin
        int unsigned d;
        snap_unexpected = env.sb.n_unexpected;
        snap_bad_bytes = env.sb.n_bad_bytes;
        snap_bad_status = env.sb.n_bad_status;
        snap_errors = idn_dv_log::errors;
        n_round++;
        round_injected = 1;
        run_kind(kinds[ki], k, d);
        t.injected += round_injected;
        finish_round(d, t);
        if ((k + 1) % 100 == 0 && k + 1 < per_kind)
          idn_dv_log::info(
              $sformatf("faults: %s: %0d rounds, %0d errors so far", kinds[ki], k + 1, t.errors));
      end
      $display("%s", $sformatf(
                         {"faults: %s injected %0d completed_once %0d lost %0d duplicated %0d",
                          " wrong_bytes %0d frames_leaked %0d hangs %0d wrong_status %0d",
                          " errors %0d"}, kinds[ki], t.injected, t.completed_once, t.lost,
                           t.duplicated, t.wrong_bytes, t.frames_leaked, t.hangs, t.wrong_status,
                           t.errors));
      if (t.completed_once != t.injected || t.lost != 0 || t.duplicated != 0 ||
          t.wrong_bytes != 0 || t.frames_leaked != 0 || t.hangs != 0 || t.wrong_status != 0 ||
          t.errors != 0)
        idn_dv_log::error($sformatf("faults: %s: a fault was not contained", kinds[ki]));
    end
  endtask
endclass
