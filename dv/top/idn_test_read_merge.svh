// idn_test_read_merge: the read plane-pair merge window (interface contract, "Read plane-pair
// merge window"; REG_READ_MERGE, reset 256). Each case runs on an idle die, with every
// earlier command complete. (a) At the reset window, two reads of the two planes of one
// page (blocks 2k and 2k + 1) posted in one doorbell go as one two-plane read: the die
// model logs 32h and one array read of both rows, and no other array read of either row.
// (b) With the window at 0, lone reads give the base time from a read's post to the die's
// 00h. (c) With the window at WAIT cycles, a lone read reaches the die's 00h no sooner
// than WAIT cycles after its post and no later than WAIT plus the longest base time plus
// SLACK. (d) A lone read, then a read of another page of the die posted GAP cycles later
// (GAP well inside the window): the first read's 00h comes after the second's post and
// within the base time plus SLACK of it (the wait ended at once), well before the window
// would have ended. (e) A lone read, then its plane partner posted GAP cycles later: one
// two-plane read (32h), its 00h after the partner's post. The scoreboard checks every
// byte against the reference model. Cycles are core cycles (the die model's clock).
class idn_test_read_merge extends idn_test_base;
  localparam int unsigned WAIT = 3000;
  localparam int unsigned GAP = 1200;
  localparam int unsigned SLACK = 400;
  localparam int unsigned BASE_RUNS = 3;
  int unsigned blk_next = 500;
  longint unsigned base_max;

  static function idn_test_base make(idn_env env_i);
    idn_test_read_merge t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i);
    super.new(env_i, "read_merge");
  endfunction

  virtual function void setup();
    super.setup();
    env.set_die_times(600, 900, 1500);
    env.max_cycles = 2000000;
  endfunction

  // A fresh even block (plane 0); block + 1 is its plane partner.
  function int unsigned next_pair();
    int unsigned b;
    b = blk_next;
    blk_next += 2;
    return b;
  endfunction

  // Index of the first command opc in die d's command log from index from on, -1 if none.
  function int find_cmd(int unsigned d, byte unsigned opc, int unsigned from);
    for (int unsigned i = from; i < env.dies[d].cmd_log.size(); i++)
    if (env.dies[d].cmd_log[i].opc == opc) return int'(i);
    return -1;
  endfunction

  // Cycle of the first 00h on die d from command-log index from on (0 with an error if none).
  function longint unsigned first_00h(int unsigned d, int unsigned from, string what);
    int i;
    i = find_cmd(d, 8'h00, from);
    if (i < 0) begin
      idn_dv_log::error($sformatf("read_merge: %s: no 00h on die %0d", what, d));
      return 0;
    end
    return env.dies[d].cmd_log[i].at;
  endfunction

  // Array reads of die d from log index from on: whether one read both rows of page pg of
  // blocks blk and blk + 1, and how many read either row.
  function void pair_reads(int unsigned d, int unsigned blk, int unsigned pg, int unsigned from,
                           output bit joined, output int unsigned n);
    int unsigned r0;
    int unsigned r1;
    r0 = idn_ref_model::row_of(blk, pg);
    r1 = idn_ref_model::row_of(blk + 1, pg);
    joined = 0;
    n = 0;
    for (int unsigned i = from; i < env.dies[d].arr_log.size(); i++) begin
      bit h0;
      bit h1;
      if (env.dies[d].arr_log[i].op != int'(idn_nand_die::ARR_READ)) continue;
      h0 = 0;
      h1 = 0;
      for (int unsigned k = 0; k < env.dies[d].arr_log[i].nrows && k < 2; k++) begin
        if (env.dies[d].arr_log[i].rows[k] == r0) h0 = 1;
        if (env.dies[d].arr_log[i].rows[k] == r1) h1 = 1;
      end
      if (h0 || h1) n++;
      if (h0 && h1) joined = 1;
    end
  endfunction

  task set_window(int unsigned cycles);
    logic [31:0] v;
    env.apb.write(REG_READ_MERGE, cycles);
    env.apb.read(REG_READ_MERGE, v);
    if (v != cycles)
      idn_dv_log::error($sformatf("read_merge: REG_READ_MERGE reads %0d after %0d", v, cycles));
  endtask

  // The pair of reads of page pg of blocks blk, blk + 1 went as one two-plane read (32h).
  function void expect_joined(int unsigned d, int unsigned blk, int unsigned pg, int unsigned alog0,
                              int unsigned clog0, string what);
    bit joined;
    int unsigned n;
    string kind;
    pair_reads(d, blk, pg, alog0, joined, n);
    kind = "none two-plane";
    if (joined) kind = "one of them two-plane";
    if (!joined || n != 1)
      idn_dv_log::error($sformatf(
                        "read_merge: %s: die %0d blocks %0d/%0d page %0d: %0d array reads, %s",
                        what,
                        d,
                        blk,
                        blk + 1,
                        pg,
                        n,
                        kind
                        ));
    if (find_cmd(d, 8'h32, clog0) < 0)
      idn_dv_log::error($sformatf("read_merge: %s: no 32h on die %0d", what, d));
  endfunction

  virtual task body();
    int unsigned d;
    logic [31:0] v;
    d = 1 % NUM_DIES;
    env.apb.read(REG_READ_MERGE, v);
    if (v != 256)
      idn_dv_log::error($sformatf("read_merge: REG_READ_MERGE reads %0d, reset 256", v));
    // (a) Both planes of one page in one doorbell, at the reset window.
    begin
      idn_cmd r0;
      idn_cmd r1;
      int unsigned blk;
      int unsigned alog0;
      int unsigned clog0;
      blk = next_pair();
      env.preload_page(d, blk, 2, T_MIN);
      env.preload_page(d, blk + 1, 2, T_MIN);
      alog0 = env.dies[d].arr_log.size();
      clog0 = env.dies[d].cmd_log.size();
      r0 = env.new_read(d, blk, 2, full_mask(), T_MIN);
      r1 = env.new_read(d, blk + 1, 2, full_mask(), T_MIN);
      env.fw.post(r0, 0, 0);
      env.fw.post(r1, 0, 0);
      env.fw.ring_doorbell(0);
      env.fw.wait_idle(200000, "read_merge: pair in one doorbell");
      expect_joined(d, blk, 2, alog0, clog0, "pair in one doorbell");
    end
    // (b) Base time from post to 00h without a window.
    set_window(0);
    base_max = 0;
    for (int unsigned i = 0; i < BASE_RUNS; i++) begin
      idn_cmd r;
      int unsigned blk;
      int unsigned clog0;
      longint unsigned at;
      blk = next_pair();
      env.preload_page(d, blk, 1, T_MAX);
      clog0 = env.dies[d].cmd_log.size();
      r = env.new_read(d, blk, 1, full_mask(), T_MAX);
      env.fw.post(r, 0);
      env.fw.wait_idle(200000, "read_merge: lone read without a window");
      at = first_00h(d, clog0, "lone read without a window");
      if (at > r.posted_cycle && at - r.posted_cycle > base_max) base_max = at - r.posted_cycle;
    end
    idn_dv_log::info($sformatf("read_merge: base time post to 00h at most %0d cycles", base_max));
    if (base_max == 0 || base_max + SLACK >= GAP)
      idn_dv_log::error(
          $sformatf(
          "read_merge: base time %0d cycles (plus %0d) not inside the gap %0d", base_max, SLACK, GAP
          ));
    // (c) A lone read waits the window.
    set_window(WAIT);
    begin
      idn_cmd r;
      int unsigned blk;
      int unsigned clog0;
      longint unsigned at;
      longint unsigned gap;
      blk = next_pair();
      env.preload_page(d, blk, 1, T_MIN);
      clog0 = env.dies[d].cmd_log.size();
      r = env.new_read(d, blk, 1, full_mask(), T_MIN);
      env.fw.post(r, 0);
      env.fw.wait_idle(200000, "read_merge: lone read");
      at  = first_00h(d, clog0, "lone read");
      gap = at - r.posted_cycle;
      idn_dv_log::info($sformatf(
                       "read_merge: lone read, window %0d: post to 00h %0d cycles", WAIT, gap));
      if (at < r.posted_cycle || gap < WAIT || gap > WAIT + base_max + SLACK)
        idn_dv_log::error($sformatf(
                          "read_merge: lone read, window %0d: post to 00h %0d cycles, %s %0d..%0d",
                          WAIT,
                          gap,
                          "not in",
                          WAIT,
                          WAIT + base_max + SLACK
                          ));
    end
    // (d) A read of another page queued behind ends the wait.
    begin
      idn_cmd r;
      idn_cmd q;
      int unsigned blk;
      int unsigned clog0;
      longint unsigned at;
      blk = next_pair();
      env.preload_page(d, blk, 4, T_MIN);
      env.preload_page(d, blk + 2, 6, T_MAX);
      clog0 = env.dies[d].cmd_log.size();
      r = env.new_read(d, blk, 4, full_mask(), T_MIN);
      env.fw.post(r, 0);
      env.wait_cycles(GAP);
      q = env.new_read(d, blk + 2, 6, full_mask(), T_MAX);
      env.fw.post(q, 1);
      blk_next += 2;
      env.fw.wait_idle(200000, "read_merge: read queued behind");
      at = first_00h(d, clog0, "read queued behind");
      idn_dv_log::info($sformatf(
                       "read_merge: read queued behind %0d cycles after: first 00h %0d cycles %s",
                       q.posted_cycle - r.posted_cycle,
                       longint'(at) - longint'(q.posted_cycle),
                       "after its post"
                       ));
      if (at < q.posted_cycle || at > q.posted_cycle + base_max + SLACK ||
          at >= r.posted_cycle + WAIT)
        idn_dv_log::error($sformatf(
                          "read_merge: read queued behind (posted %0d, %0d): 00h at %0d, %s",
                          r.posted_cycle,
                          q.posted_cycle,
                          at,
                          "not within the base time of the second post"
                          ));
    end
    // (e) The plane partner posted inside the window joins the lone read.
    begin
      idn_cmd r0;
      idn_cmd r1;
      int unsigned blk;
      int unsigned alog0;
      int unsigned clog0;
      longint unsigned at;
      blk = next_pair();
      env.preload_page(d, blk, 3, T_MAX);
      env.preload_page(d, blk + 1, 3, T_MAX);
      alog0 = env.dies[d].arr_log.size();
      clog0 = env.dies[d].cmd_log.size();
      r1 = env.new_read(d, blk + 1, 3, full_mask(), T_MAX);
      env.fw.post(r1, 2);
      env.wait_cycles(GAP);
      r0 = env.new_read(d, blk, 3, full_mask(), T_MAX);
      env.fw.post(r0, 3);
      env.fw.wait_idle(200000, "read_merge: partner inside the window");
      expect_joined(d, blk, 3, alog0, clog0, "partner inside the window");
      at = first_00h(d, clog0, "partner inside the window");
      if (at < r0.posted_cycle)
        idn_dv_log::error($sformatf(
                          "read_merge: partner inside the window: 00h at %0d before its post %0d",
                          at,
                          r0.posted_cycle
                          ));
    end
    set_window(256);
  endtask
endclass
