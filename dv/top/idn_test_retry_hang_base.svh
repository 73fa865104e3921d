// idn_test_retry_hang_base: rounds of the tests retry_feat_hang and retry_read_hang, the
// retries count of a read whose retry hangs in one of its steps (the faults and recovery
// chapter, "Completion fields", "Abort by tag"; the interface contract, "Fault, recovery
// and scheduling fields", nand_done_t.read_sent: a retry counts once its array read has
// reached the die, whatever ends it afterwards). Read retry on (REG_RETRY_FEAT 189h,
// REG_RETRY_DEFAULT 01020304h, the firmware's 16 table entries). One round: a read of a
// fresh page of die d, ECC, retry_max r, table entry retry_first; one sector of it has
// t + 2 errors that the first h array reads see and at most t persistent ones, so the
// reference model predicts h failed attempts and a correcting retry h. The die model hangs
// retry h: its set features stays busy until reset (HANG_FEAT), or the array read after
// it does (HANG_READ). Expected: ST_TIMEOUT with retries h - 1 (the hung retry's read never
// reached the die) or h (it did); the die's feature writes are retry 1 .. h's table entries
// in order (defaults between them allowed) at the retry feature address; no array read
// (HANG_FEAT) or exactly the one hung array read with its 30h (HANG_READ) between retry h's
// feature write and the die's FFh; one FFh in the round, to die d alone; no channel reset
// (ERR_CHAN_RESET); after the FFh the default written to the retry feature before the die's
// next array read and held; the die not offline; a read of the channel's other die posted
// while the retry hangs, and a read of die d after the round, complete SUCCESS as the
// model predicts. The scoreboard counts each command's array reads against its retries
// (check_op_count).
class idn_test_retry_hang_base extends idn_test_recov_base;
  typedef enum {
    HANG_FEAT,
    HANG_READ
  } hang_e;

  typedef struct {
    int unsigned retry_max;
    int unsigned hang_at;  // retry whose step hangs, 1 .. retry_max
    int unsigned retry_first;
    int unsigned tmo_misc;
    int unsigned tmo_read;
  } round_t;

  localparam logic [31:0] DEFAULT = 32'h0102_0304;
  localparam int unsigned ROUND_BOUND = 200000;

  hang_e       kind;
  round_t      rounds           [$];
  int unsigned blk_next              = 600;
  int unsigned n_rounds_checked;

  function new(idn_env env_i, string name_i, hang_e kind_i);
    super.new(env_i, name_i);
    kind = kind_i;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.retry_defined = 1;
    env.fw.retry_feat_addr = 8'h89;
    env.fw.retry_default = DEFAULT;
    env.fw.timeout_read = 3000;
    env.fw.timeout_misc = 2505;
    env.sb.check_op_count = 1;
    env.max_cycles = 3000000;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  // Table entry of retry k (1 ..) of a read whose first entry is rf.
  function logic [31:0] entry(int unsigned rf, int unsigned k);
    return env.fw.retry_table[(rf+k-1)%16];
  endfunction

  // Sectors read: the whole page in boot, the first four sectors in datacenter.
  function int unsigned read_mask();
    return full_mask() & 32'hF;
  endfunction

  // Sector s of die d's row: n distinct flips, the first n_transient of them seen by the
  // first reads array reads only, the rest by every read.
  function void inject_errors(int unsigned d, int unsigned row, int unsigned s, int unsigned t,
                              int unsigned n, int unsigned n_transient, int unsigned reads);
    bit used[int unsigned];
    int unsigned bits;
    int unsigned k;
    bits = MSG_BITS + par_bits(t);
    k = 0;
    while (k < n) begin
      int unsigned idx;
      idx = $urandom % bits;
      if (used.exists(idx)) continue;
      used[idx] = 1;
      if (k < n_transient) env.inject_flip(d, row, s, idx, 0, reads, t);
      else env.inject_flip(d, row, s, idx, 0, 0, t);
      k++;
    end
  endfunction

  // Cycle of die d's first command opc at or after cycle at, 0 if none.
  function longint unsigned first_cmd(int unsigned d, byte unsigned opc, longint unsigned at);
    foreach (env.dies[d].cmd_log[i])
    if (env.dies[d].cmd_log[i].opc == opc && env.dies[d].cmd_log[i].at >= at)
      return env.dies[d].cmd_log[i].at;
    return 0;
  endfunction

  // Commands opc of die d in the cycles (from, to).
  function int unsigned cmds_between(int unsigned d, byte unsigned opc, longint unsigned from,
                                     longint unsigned to);
    int unsigned n;
    n = 0;
    foreach (env.dies[d].cmd_log[i])
    if (env.dies[d].cmd_log[i].opc == opc && env.dies[d].cmd_log[i].at > from &&
        env.dies[d].cmd_log[i].at < to)
      n++;
    return n;
  endfunction

  // Array reads of die d's row in the cycles [from, to).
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

  // Die d's feature writes from index from on, before cycle to: every one at the retry
  // feature address; the values other than the default are retry 1 .. h's entries in order.
  function void check_retry_feats(int unsigned d, int unsigned from, longint unsigned to,
                                  int unsigned rf, int unsigned h, string what);
    logic [31:0] seen[$];
    string s;
    bit bad;
    bad = 0;
    s   = "";
    for (int unsigned i = from; i < env.dies[d].feat_log.size(); i++) begin
      if (env.dies[d].feat_log[i].at >= to) break;
      s = {
        s,
        $sformatf(
            " %h=%h@%0d",
            env.dies[d].feat_log[i].addr,
            env.dies[d].feat_log[i].value,
            env.dies[d].feat_log[i].at
        )
      };
      if (env.dies[d].feat_log[i].addr != env.fw.retry_feat_addr) bad = 1;
      if (env.dies[d].feat_log[i].value != DEFAULT) seen.push_back(env.dies[d].feat_log[i].value);
    end
    if (seen.size() != h) bad = 1;
    foreach (seen[k]) if (k < h && seen[k] != entry(rf, k + 1)) bad = 1;
    if (bad)
      idn_dv_log::error($sformatf(
                        "%s: %s: die %0d's feature writes before its FFh are not %s (%0d): %s",
                        name,
                        what,
                        d,
                        "the entries of retries 1 .. h at the retry feature address",
                        h,
                        s
                        ));
  endfunction

  // After the reset at rst: the default written to the retry feature before die d's next
  // array read, and held.
  function void check_default_after(int unsigned d, longint unsigned rst, string what);
    longint unsigned next_op;
    bit wrote;
    byte unsigned fa;
    fa = env.fw.retry_feat_addr;
    next_op = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (env.dies[d].arr_log[i]) begin
      if (env.dies[d].arr_log[i].at > rst &&
          env.dies[d].arr_log[i].op != int'(idn_nand_die::ARR_RESET)) begin
        next_op = env.dies[d].arr_log[i].at;
        break;
      end
    end
    wrote = 0;
    foreach (env.dies[d].feat_log[i]) begin
      if (env.dies[d].feat_log[i].at > rst && env.dies[d].feat_log[i].at < next_op) begin
        if (env.dies[d].feat_log[i].addr == fa && env.dies[d].feat_log[i].value == DEFAULT)
          wrote = 1;
        else
          idn_dv_log::error($sformatf(
                            "%s: %s: die %0d: feature write %h=%h after its FFh, not the default",
                            name,
                            what,
                            d,
                            env.dies[d].feat_log[i].addr,
                            env.dies[d].feat_log[i].value
                            ));
      end
    end
    if (!wrote)
      idn_dv_log::error($sformatf(
                        "%s: %s: die %0d: no write of the default %h to feature %h %s",
                        name,
                        what,
                        d,
                        DEFAULT,
                        fa,
                        "between its FFh and its next array read"
                        ));
    if (!env.dies[d].features.exists(fa) || env.dies[d].features[fa] !== DEFAULT)
      idn_dv_log::error($sformatf(
                        "%s: %s: die %0d holds feature %h = %h, not the default %h",
                        name,
                        what,
                        d,
                        fa,
                        env.dies[d].features.exists(
                            fa
                        ) ? env.dies[d].features[fa] : 32'hx,
                        DEFAULT
                        ));
  endfunction

  // Arms die d's hang of the retry's step whose feature write is value.
  function void arm(int unsigned d, logic [31:0] value);
    if (kind == HANG_FEAT) begin
      env.dies[d].feat_hang_armed = 1;
      env.dies[d].feat_hang_value = value;
    end else begin
      env.dies[d].read_hang_armed = 1;
      env.dies[d].read_hang_value = value;
    end
  endfunction

  function string hang_name();
    if (kind == HANG_FEAT) return "feature write hangs";
    return "array read hangs";
  endfunction

  function int unsigned hangs(int unsigned d);
    return (kind == HANG_FEAT) ? env.dies[d].n_feat_hang : env.dies[d].n_read_hang;
  endfunction

  function longint unsigned hang_cycle(int unsigned d);
    return (kind == HANG_FEAT) ? env.dies[d].feat_hang_at : env.dies[d].read_hang_at;
  endfunction

  task one_round(int unsigned k, round_t rd);
    idn_cmd c;
    idn_cmd nbc;
    idn_cmd probe;
    int unsigned d;
    int unsigned nb;
    int unsigned blk;
    int unsigned row;
    int unsigned t;
    int unsigned s;
    int unsigned persist;
    int unsigned feat_mark;
    int unsigned hangs0;
    int unsigned exp_retries;
    int unsigned n;
    int unsigned n_ffh;
    longint unsigned t0;
    longint unsigned tf;
    longint unsigned rst;
    logic [31:0] v;
    logic [31:0] hung_value;
    string what;
    d = (k * (DIES_PER_CH + 1)) % NUM_DIES;
    nb = (d / DIES_PER_CH) * DIES_PER_CH + (d % DIES_PER_CH + 1) % DIES_PER_CH;
    blk = next_block();
    row = idn_ref_model::row_of(blk, 0);
    t = (k % 2 == 0) ? T_MIN : (T_MIN + T_MAX) / 2;
    s = $urandom % $countones(read_mask());
    persist = $urandom % (t + 1);
    what = $sformatf(
        "round %0d (die %0d, t %0d, retry_max %0d, retry %0d's %s, retry_first %0d, %s %0d/%0d)",
        k,
        d,
        t,
        rd.retry_max,
        rd.hang_at,
        hang_name(),
        rd.retry_first,
        "timeout_misc/read",
        rd.tmo_misc,
        rd.tmo_read
    );
    env.fw.wait_idle(ROUND_BOUND, {what, ": before"});
    env.fw.timeout_misc = rd.tmo_misc;
    env.fw.timeout_read = rd.tmo_read;
    env.apb.write(REG_TIMEOUT_MISC, rd.tmo_misc);
    env.apb.write(REG_TIMEOUT_READ, rd.tmo_read);
    clear_causes();
    t0 = env.dies[d].now;
    feat_mark = env.dies[d].feat_log.size();
    hangs0 = hangs(d);
    hung_value = entry(rd.retry_first, rd.hang_at);
    env.preload_page(d, blk, 0, t);
    env.preload_page(nb, blk, 0, t);
    inject_errors(d, row, s, t, t + 2, t + 2 - persist, rd.hang_at);
    arm(d, hung_value);
    c = env.new_read(d, blk, 0, read_mask(), t, 0, rd.retry_max);
    c.retry_first = rd.retry_first;
    c.note = (kind == HANG_FEAT) ? "retry feature write hangs" : "retry array read hangs";
    env.fw.post(c, k % 4);
    // The model's attempts without the hang: h failed, retry h corrects.
    if (!c.check_retries || c.exp_retries != rd.hang_at ||
        c.att_failed.size() != rd.hang_at + 1 || c.att_failed[rd.hang_at-1] == 0)
      idn_dv_log::error($sformatf(
                        "%s: %s: the model predicts %0d retries in %0d attempts, not %0d %s",
                        name,
                        what,
                        c.exp_retries,
                        c.att_failed.size(),
                        rd.hang_at,
                        "failed attempts and a correcting retry"
                        ));
    // The completion from the specification: the hung retry counts once its array read
    // reached the die.
    exp_retries = (kind == HANG_FEAT) ? rd.hang_at - 1 : rd.hang_at;
    c.st_allowed.delete();
    c.st_allowed.push_back(ST_TIMEOUT);
    c.check_retries = 1;
    c.exp_retries = exp_retries;
    c.check_masks = 0;
    c.check_counts = 0;
    c.check_sectors = 0;
    // The neighbour's read while the retry hangs.
    n = 0;
    while (hangs(
        d
    ) == hangs0 && !c.done && n < ROUND_BOUND) begin
      env.wait_cycles(1);
      n++;
    end
    if (hangs(d) == hangs0) begin
      idn_dv_log::error($sformatf(
                        "%s: %s: %s before retry %0d's feature write %h",
                        name,
                        what,
                        c.done ? "completed" : "no hang",
                        rd.hang_at,
                        hung_value
                        ));
      env.dies[d].feat_hang_armed = 0;
      env.dies[d].read_hang_armed = 0;
    end
    nbc = env.new_read(nb, blk, 0, read_mask(), t);
    nbc.note = "neighbour of the hung retry";
    env.fw.post(nbc, (k + 1) % 4);
    env.fw.wait_cmd(c, ROUND_BOUND);
    env.fw.wait_idle(ROUND_BOUND, what);
    if (!c.done) return;
    if (c.cpl.status != ST_TIMEOUT || 32'(c.cpl.retries) != exp_retries)
      idn_dv_log::error($sformatf(
                        "%s: %s: completed status %h retries %0d, expected %h (TIMEOUT) %0d",
                        name,
                        what,
                        c.cpl.status,
                        c.cpl.retries,
                        ST_TIMEOUT,
                        exp_retries
                        ));
    if (nbc.done && nbc.cpl.status != ST_SUCCESS)
      idn_dv_log::error($sformatf(
                        "%s: %s: the neighbour die %0d's read completed %h, not SUCCESS",
                        name,
                        what,
                        nb,
                        nbc.cpl.status
                        ));
    // The die's logs: retry h's feature write at tf, then the FFh.
    tf  = hang_cycle(d);
    rst = first_cmd(d, 8'hFF, tf);
    if (hangs(d) == hangs0 || rst == 0) begin
      idn_dv_log::error($sformatf(
                        "%s: %s: die %0d: %s",
                        name,
                        what,
                        d,
                        (rst == 0) ? "no FFh after the hang" : "the hang never came"
                        ));
      return;
    end
    check_retry_feats(d, feat_mark, rst, rd.retry_first, rd.hang_at, what);
    if (reads_between(d, row, t0, tf) != rd.hang_at)
      idn_dv_log::error($sformatf(
                        "%s: %s: die %0d read the page %0d times before retry %0d's feature %s",
                        name,
                        what,
                        d,
                        reads_between(
                            d, row, t0, tf
                        ),
                        rd.hang_at,
                        $sformatf(
                            "write, expected %0d (the first read and %0d retries)",
                            rd.hang_at,
                            rd.hang_at - 1
                        )
                        ));
    if (kind == HANG_FEAT) begin
      if (reads_between(d, row, tf, rst) != 0 || cmds_between(d, 8'h30, tf, rst) != 0)
        idn_dv_log::error($sformatf(
                          "%s: %s: die %0d: %0d array reads and %0d 30h between the hung %s",
                          name,
                          what,
                          d,
                          reads_between(
                              d, row, tf, rst
                          ),
                          cmds_between(
                              d, 8'h30, tf, rst
                          ),
                          "feature write and the FFh, expected none"
                          ));
    end else begin
      if (reads_between(
              d, row, tf, rst
          ) != 1 || cmds_between(
              d, 8'h30, tf, rst
          ) != 1 || env.dies[d].count_ops(
              idn_nand_die::ARR_READ, row
          ) != rd.hang_at + 1)
        idn_dv_log::error($sformatf(
                          "%s: %s: die %0d: %0d array reads and %0d 30h between retry %0d's %s",
                          name,
                          what,
                          d,
                          reads_between(
                              d, row, tf, rst
                          ),
                          cmds_between(
                              d, 8'h30, tf, rst
                          ),
                          rd.hang_at,
                          "feature write and the FFh, expected its one hung array read"
                          ));
    end
    // One FFh in the round, to die d alone; no channel reset.
    for (int unsigned e = 0; e < NUM_DIES; e++) begin
      n_ffh = cmds_since(e, 8'hFF, t0) + cmds_since(e, 8'hFA, t0);
      if (n_ffh != ((e == d) ? 1 : 0))
        idn_dv_log::error($sformatf(
                          "%s: %s: die %0d got %0d resets (FFh, FAh) in the round, expected %0d",
                          name,
                          what,
                          e,
                          n_ffh,
                          (e == d) ? 1 : 0
                          ));
    end
    read_reg(REG_ERR_CAUSE, v);
    if (v[ERR_CHAN_RESET])
      idn_dv_log::error(
          $sformatf(
          "%s: %s: ERR_CAUSE.CHAN_RESET set by a die time-out (REG_ERR_CAUSE %h)", name, what, v));
    read_reg(REG_DIE_OFFLINE, v);
    if (v[d])
      idn_dv_log::error($sformatf("%s: %s: die %0d offline after its reset", name, what, d));
    // The die serves a read after its reset.
    env.preload_page(d, blk + 1, 0, t);
    probe = env.new_read(d, blk + 1, 0, read_mask(), t, 0, rd.retry_max);
    probe.retry_first = rd.retry_first;
    probe.note = "after the reset";
    env.fw.post(probe, (k + 2) % 4);
    env.fw.wait_cmd(probe, ROUND_BOUND);
    if (probe.done && probe.cpl.status != ST_SUCCESS)
      idn_dv_log::error($sformatf(
                        "%s: %s: die %0d's read after the reset completed %h, not SUCCESS",
                        name,
                        what,
                        d,
                        probe.cpl.status
                        ));
    check_default_after(d, rst, what);
    n_rounds_checked++;
    idn_dv_log::info($sformatf(
                     "%s: %s: status %h retries %0d; retry %0d's feature write at %0d, %s %0d",
                     name,
                     what,
                     c.cpl.status,
                     c.cpl.retries,
                     rd.hang_at,
                     tf,
                     "FFh at",
                     rst
                     ));
  endtask

  virtual task body();
    foreach (rounds[k]) one_round(k, rounds[k]);
    if (n_rounds_checked != rounds.size())
      idn_dv_log::error(
          $sformatf(
          "%s: %0d of %0d rounds reached their checks", name, n_rounds_checked, rounds.size()));
  endtask
endclass
