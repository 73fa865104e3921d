// idn_test_retry_cut_reset: a read retry cut by a channel reset at each point of the retry
// (faults and recovery chapter, "Completion fields", "What a flushed operation becomes",
// "Channel reset"; interface contract, nand_done_t.read_sent): retries counts the retries
// whose array read reached the die. Die V of channel 0 reads a page at t_min + 1 whose
// sector s has t + 2 errors that only the first array read sees (retry_max 2, read retry
// on): the first attempt fails, retry 1 (table entry 0) corrects. Die A of the same channel
// reads under a long tR. Busy waits poll the status (REG_RB_WIRED 0, poll interval 32);
// the fault is a die that goes silent at its next status read, so the PHY adapter's status
// wait expires (timeout_misc 4,097: the adapter's wait ends before a busy wait loaded with
// it, which counts whole ticks of 256 cycles) and the channel is reset. Rounds:
//   (a) A silent once V's retry feature write reached V (V's tFEAT 400 cycles, so V is
//       still in its feature busy wait), reissue_max 2: V's read is re-issued at the same
//       retry step and completes SUCCESS with retries 1 (REG_STAT_REISSUE + 1);
//   (b) the same with reissue_max 0: CHAN_RESET, retries 0;
//   (c) V itself silent at the status read of its tFEAT wait: TIMEOUT, retries 0;
//   (d) A silent after V's retry array read started and its first poll answered (V's
//       retry tR 20,000 cycles): SUCCESS with retries 1 after the re-issue (reissue_max
//       2), CHAN_RESET with retries 1 (reissue_max 0).
// A's read completes TIMEOUT in (a), (b), (d). Each round checks from the die logs that the
// scenario happened (the retry's feature write, the FFh of the channel reset after it, no
// array read of the cut attempt in (a) to (c), one cut during its tR in (d), the re-issue's
// feature write of entry 0 and its array read), ERR_CHAN_RESET and the FFh on the other
// die; status and retries against the model where it predicts them, else as above.
class idn_test_retry_cut_reset extends idn_test_recov_base;
  localparam int unsigned RETRY_MAX = 2;
  localparam int unsigned TMO_MISC = 4097;
  localparam int unsigned POLL = 32;
  localparam int unsigned AGGR_TR = 60000;
  localparam int unsigned VICTIM_RETRY_TR = 20000;
  localparam int unsigned VICTIM_FEAT_BUSY = 400;
  localparam int unsigned BOUND = 200000;

  typedef enum {
    CUT_FEAT_OTHER,
    CUT_FEAT_OWN,
    CUT_READ_OTHER
  } cut_e;

  int unsigned blk_next = 640;
  int unsigned die_v;
  int unsigned die_a;
  string failed_rounds;

  function new(idn_env env_i);
    super.new(env_i, "retry_cut_reset");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_retry_cut_reset t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.timeout_misc = TMO_MISC;
    env.fw.timeout_read = 200000;
    env.fw.poll_interval = POLL;
    env.max_cycles = 3000000;
    die_v = 0;
    die_a = 1 % DIES_PER_CH;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 2;
    return b;
  endfunction

  task set_reissue_max(int unsigned n);
    env.apb.write(REG_RECOV_CTRL, n);
    env.model.reissue_max = n;
  endtask

  // Index in die d's array log of the first read of row at or after cycle at, -1 if none.
  function int read_at_or_after(int unsigned d, int unsigned row, longint unsigned at);
    foreach (env.dies[d].arr_log[i])
    if (env.dies[d].arr_log[i].op == int'(idn_nand_die::ARR_READ) &&
        env.dies[d].arr_log[i].rows[0] == row && env.dies[d].arr_log[i].at >= at)
      return int'(i);
    return -1;
  endfunction

  // Array reads of row on die d in cycles [from, to).
  function int unsigned reads_between(int unsigned d, int unsigned row, longint unsigned from,
                                      longint unsigned to);
    int unsigned n;
    n = 0;
    foreach (env.dies[d].arr_log[i])
    if (env.dies[d].arr_log[i].op == int'(idn_nand_die::ARR_READ) &&
        env.dies[d].arr_log[i].rows[0] == row && env.dies[d].arr_log[i].at >= from &&
        env.dies[d].arr_log[i].at < to)
      n++;
    return n;
  endfunction

  // Cycle of the first command opc on die d at or after cycle at; 0 if none.
  function longint unsigned cmd_at_or_after(int unsigned d, byte unsigned opc, longint unsigned at);
    foreach (env.dies[d].cmd_log[i])
    if (env.dies[d].cmd_log[i].opc == opc && env.dies[d].cmd_log[i].at >= at)
      return env.dies[d].cmd_log[i].at;
    return 0;
  endfunction

  // Cycle of the first feature write of value on die d from log index from and at or after
  // cycle at; 0 if none.
  function longint unsigned feat_at_or_after(int unsigned d, logic [31:0] value, int unsigned from,
                                             longint unsigned at);
    for (int unsigned i = from; i < env.dies[d].feat_log.size(); i++)
    if (env.dies[d].feat_log[i].addr == env.fw.retry_feat_addr &&
        env.dies[d].feat_log[i].value == value && env.dies[d].feat_log[i].at >= at)
      return env.dies[d].feat_log[i].at;
    return 0;
  endfunction

  function void bad(string what, string msg);
    idn_dv_log::error($sformatf("retry_cut_reset: %s: %s", what, msg));
  endfunction

  // One round: the cut, reissue_max, and the completion the specification gives V's read.
  task round(cut_e cut, int unsigned reissue_max, byte unsigned want_st, int unsigned want_retries,
             int unsigned want_reissue, string what);
    idn_nand_die v;
    idn_nand_die a;
    idn_nand_die faulty;
    idn_cmd cv;
    idn_cmd ca;
    logic [31:0] re0;
    logic [31:0] entry0;
    int unsigned b;
    int unsigned row;
    int unsigned s;
    int unsigned t;
    int unsigned arr0;
    int unsigned feat0;
    int unsigned sil0;
    int unsigned err0;
    int unsigned n;
    int idx;
    longint unsigned t_post;
    longint unsigned t_feat;
    longint unsigned t_read;
    longint unsigned t_fault;
    longint unsigned t_ffh;
    longint unsigned t_refeat;
    bit seen;
    bit scenario;
    v = env.dies[die_v];
    a = env.dies[die_a];
    faulty = (cut == CUT_FEAT_OWN) ? v : a;
    entry0 = env.fw.retry_table[0];
    env.fw.wait_idle(BOUND, {what, ": before"});
    err0 = idn_dv_log::errors;
    set_reissue_max(reissue_max);
    read_reg(REG_STAT_REISSUE, re0);
    clear_causes();
    b   = next_block();
    row = idn_ref_model::row_of(b, 0);
    t   = T_MIN + 1;
    s   = $urandom % PAGE_SECTORS;
    env.preload_page(die_v, b, 0, t);
    env.inject_random(die_v, row, s, t, t + 2, 1);
    arr0   = v.arr_log.size();
    feat0  = v.feat_log.size();
    sil0   = faulty.n_silenced;
    t_post = v.now;
    if (cut == CUT_FEAT_OTHER) v.t_feat = VICTIM_FEAT_BUSY;
    if (cut != CUT_FEAT_OWN) begin
      a.t_r = AGGR_TR;
      env.preload_page(die_a, b, 0, T_MIN);
      ca = env.new_read(die_a, b, 0, full_mask(), T_MIN);
      ca.exp_bus_timeout = 1;
      ca.note = "goes silent at a status read";
      env.fw.post(ca, 1);
    end
    cv = env.new_read(die_v, b, 0, full_mask(), t, 0, RETRY_MAX);
    if (cut == CUT_FEAT_OWN) cv.exp_bus_timeout = 1;
    else cv.exp_cuts = 1;
    cv.note = what;
    env.fw.post(cv, 0);
    if (cv.st_allowed.size() != 1 || cv.st_allowed[0] != want_st)
      bad(what, $sformatf(
          "the model predicts status %p, the round expects %h", cv.st_allowed, want_st));
    if (want_st == ST_SUCCESS && (!cv.check_retries || cv.exp_retries != want_retries))
      bad(what, $sformatf(
          "the model predicts %0d retries (checked %b), the round expects %0d",
          cv.exp_retries,
          cv.check_retries,
          want_retries
          ));
    scenario = 1;
    // The first array read of V's page; later reads of V take the long retry tR in (d).
    n = 0;
    while (read_at_or_after(
        die_v, row, t_post
    ) < 0 && n < BOUND) begin
      env.wait_cycles(1);
      n++;
    end
    if (read_at_or_after(die_v, row, t_post) < 0) begin
      bad(what, "die V never read the page");
      scenario = 0;
    end
    if (cut == CUT_READ_OTHER) v.t_r = VICTIM_RETRY_TR;
    // The retry's feature write of table entry 0 reaching V.
    n = 0;
    t_feat = 0;
    while (scenario && t_feat == 0 && !cv.done && n < BOUND) begin
      env.wait_cycles(1);
      n++;
      t_feat = feat_at_or_after(die_v, entry0, feat0, t_post);
    end
    if (scenario && t_feat == 0) begin
      bad(what, $sformatf(
          "no retry feature write of entry 0 on die %0d (%s)",
          die_v,
          cv.done ? "completed" : "not completed"
          ));
      scenario = 0;
    end
    t_read = 0;
    if (scenario && cut == CUT_READ_OTHER) begin
      // The retry's array read, then two status polls of its tR: the first poll's byte
      // came back (the second poll follows it).
      n   = 0;
      idx = read_at_or_after(die_v, row, t_feat);
      while (idx < 0 && n < BOUND) begin
        env.wait_cycles(1);
        n++;
        idx = read_at_or_after(die_v, row, t_feat);
      end
      if (idx < 0) begin
        bad(what, "the retry's array read never started");
        scenario = 0;
      end else begin
        t_read = v.arr_log[idx].at;
        n = 0;
        while (cmds_since(
            die_v, 8'h70, t_read
        ) < 2 && n < BOUND) begin
          env.wait_cycles(1);
          n++;
        end
        if (cmds_since(die_v, 8'h70, t_read) < 2) begin
          bad(what, "no second status poll of the retry's tR");
          scenario = 0;
        end else if (v.arr_op != idn_nand_die::ARR_READ) begin
          bad(what, "the retry's tR ended before the fault");
          scenario = 0;
        end
      end
    end
    if (scenario && cut != CUT_FEAT_OWN && a.arr_op != idn_nand_die::ARR_READ) begin
      bad(what, $sformatf("die %0d's tR ended before the fault", die_a));
      scenario = 0;
    end
    // The fault: the die goes silent at its next status read.
    t_ffh   = 0;
    t_fault = 0;
    if (scenario) begin
      faulty.silent_status_next = 1;
      n = 0;
      while (faulty.n_silenced == sil0 && n < BOUND) begin
        env.wait_cycles(1);
        n++;
      end
      t_fault = faulty.now;
      if (faulty.n_silenced == sil0) begin
        bad(what, $sformatf("die %0d never read a status after the fault was armed", faulty.gid));
        faulty.silent_status_next = 0;
        scenario = 0;
      end
    end
    if (scenario) begin
      n = 0;
      while (cmds_since(
          die_v, 8'hFF, t_fault
      ) == 0 && n < 4 * TMO_MISC) begin
        env.wait_cycles(1);
        n++;
      end
      t_ffh = cmd_at_or_after(die_v, 8'hFF, t_fault);
      if (t_ffh == 0) begin
        bad(what, $sformatf("die %0d got no FFh after the fault", die_v));
        scenario = 0;
      end
    end
    v.t_r = 300;
    v.t_feat = env.tm.t_feat;
    a.t_r = 300;
    wait_cause(ERR_CHAN_RESET, 4 * TMO_MISC, seen);
    if (!seen) bad(what, "no channel reset (ERR_CHAN_RESET not set)");
    env.fw.wait_idle(2 * BOUND, what);
    if (!cv.done) begin
      bad(what, "V's read did not complete");
      failed_rounds = {failed_rounds, " ", what};
      return;
    end
    // The completion, against the specification.
    if (cv.cpl.status != want_st)
      bad(what, $sformatf("V's read completed %h, expected %h", cv.cpl.status, want_st));
    if (32'(cv.cpl.retries) != want_retries) begin
      string why;
      if (want_retries == 0) why = "the retry's array read never reached the die";
      else why = "the retry's array read reached the die once";
      bad(what, $sformatf(
          "V's read completed with retries %0d, expected %0d (%s)",
          cv.cpl.retries,
          want_retries,
          why
          ));
    end
    check_count(REG_STAT_REISSUE, re0, want_reissue, "REG_STAT_REISSUE", what);
    // The scenario, from the die logs.
    if (scenario) begin
      int unsigned cut_reads;
      int unsigned total;
      int unsigned want_cut;
      want_cut = (cut == CUT_READ_OTHER) ? 1 : 0;
      cut_reads = reads_between(die_v, row, t_feat, t_ffh);
      total = v.count_ops(idn_nand_die::ARR_READ, row, arr0);
      t_refeat = feat_at_or_after(die_v, entry0, feat0, t_ffh);
      if (cut_reads != want_cut)
        bad(what, $sformatf(
            "%0d array reads of the page between the retry's feature write %s",
            cut_reads,
            $sformatf(
                "(cycle %0d) and the FFh (cycle %0d), expected %0d", t_feat, t_ffh, want_cut
            )
            ));
      if (cut == CUT_READ_OTHER && t_ffh >= t_read + VICTIM_RETRY_TR)
        bad(what, "the FFh came after the retry's tR");
      if (total != 1 + want_cut + want_reissue)
        bad(what, $sformatf(
            "%0d array reads of the page, expected %0d", total, 1 + want_cut + want_reissue));
      if (want_reissue != 0) begin
        if (t_refeat == 0 || read_at_or_after(die_v, row, t_refeat) < 0)
          bad(what, "no feature write of entry 0 followed by an array read after the FFh");
      end else if (t_refeat != 0) begin
        bad(what, $sformatf("a feature write of entry 0 after the FFh (cycle %0d)", t_refeat));
      end
      for (int unsigned i = feat0; i < v.feat_log.size(); i++) begin
        if (v.feat_log[i].value != entry0 && v.feat_log[i].value != env.fw.retry_default)
          bad(what, $sformatf(
              "feature write %h at cycle %0d: a retry other than the first",
              v.feat_log[i].value,
              v.feat_log[i].at
              ));
      end
      if (v.feat_log.size() == 0 || v.feat_log[v.feat_log.size()-1].value != env.fw.retry_default)
        bad(what, "die V left at a retry level, not the default");
      if (cmds_since(die_a, 8'hFF, t_fault) == 0)
        bad(what, $sformatf("die %0d got no FFh: not a channel reset", die_a));
      idn_dv_log::info($sformatf(
                       "retry_cut_reset: %s: status %h retries %0d; %s",
                       what,
                       cv.cpl.status,
                       cv.cpl.retries,
                       $sformatf(
                           "retry feature write %0d, fault %0d, FFh %0d, reads %0d, cut reads %0d",
                           t_feat,
                           t_fault,
                           t_ffh,
                           total,
                           cut_reads
                       )
                       ));
    end
    env.check_resources({"after ", what});
    if (idn_dv_log::errors != err0) failed_rounds = {failed_rounds, " ", what};
    idn_dv_log::info(
        $sformatf(
        "retry_cut_reset: round %s: %s", what, idn_dv_log::errors != err0 ? "FAIL" : "PASS"));
  endtask

  virtual task body();
    if (DIES_PER_CH < 2) begin
      idn_dv_log::error("retry_cut_reset: needs two dies on a channel");
      return;
    end
    failed_rounds = "";
    // Busy waits by status polling on every channel (R/B not used), so that each busy wait
    // reads status bytes the fault can withhold.
    env.apb.write(REG_RB_WIRED, 32'h0);
    round(CUT_FEAT_OTHER, 2, ST_SUCCESS, 1, 1, "(a) tFEAT cut by another die, reissue_max 2");
    round(CUT_FEAT_OTHER, 0, ST_CHAN_RESET, 0, 0, "(b) tFEAT cut by another die, reissue_max 0");
    round(CUT_FEAT_OWN, 2, ST_TIMEOUT, 0, 0, "(c) own die silent in its tFEAT wait");
    round(CUT_READ_OTHER, 2, ST_SUCCESS, 1, 1, "(d1) retry tR cut by another die, reissue_max 2");
    round(CUT_READ_OTHER, 0, ST_CHAN_RESET, 1, 0,
          "(d2) retry tR cut by another die, reissue_max 0");
    set_reissue_max(2);
    // Both dies serve reads afterwards.
    for (int unsigned i = 0; i < 2; i++) begin
      int unsigned d;
      int unsigned b;
      d = (i == 0) ? die_v : die_a;
      b = next_block();
      env.preload_page(d, b, 0, T_MIN);
      env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), i);
    end
    idn_dv_log::info(
        $sformatf(
        "retry_cut_reset: rounds failed:%s", failed_rounds.len() == 0 ? " none" : failed_rounds));
  endtask
endclass
