// idn_test_ring_base: rings kept topped up, and the hand-over log read in windows, for the
// ring-share and ring-regulator tests. Each ring r owns the tags t with t % 4 == r (its
// pool), so that no ring waits for a tag another ring's commands hold and the firmware's
// posting order cannot set the shares: a feeder process per ring posts a new command
// (make_ring_cmd) as soon as one of its pool's tags is free, then rings the doorbell once
// for the posts of that pass. Service is measured where it is decided: every descriptor
// handed over to validation, logged by idn_dv_hand_probe (bound into idn_frontend), with
// its charge computed from the descriptor as the specification defines it (sectors in its
// mask times sector_bytes for a read or program, 0 for an erase or reset).
class idn_test_ring_base extends idn_test_base;
  bit          feeding     [4];
  int unsigned feed_min_out[4];  // fewest commands of the ring posted and not completed
  bit          watch_out;
  int unsigned pool_size;

  function new(idn_env env_i, string name_i);
    super.new(env_i, name_i);
    pool_size = NUM_TAGS / 4;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.ring_log2 = '{8, 8, 8, 8};
  endfunction

  // The command a feeder posts next (its tag and ring are set by the feeder).
  virtual function idn_cmd make_ring_cmd();
    return env.new_read($urandom % NUM_DIES, 200 + $urandom % 600, $urandom % CFG.pages_per_block,
                        1, T_MIN);
  endfunction

  static function int unsigned charge(idn_dv_cfg_pkg::hand_rec_t h);
    if (h.opcode == DESC_OP_READ || h.opcode == DESC_OP_PROGRAM)
      return $countones(h.mask[PAGE_SECTORS-1:0]) * SECTOR_BYTES;
    return 0;
  endfunction

  // Keeps ring r topped up while feeding[r] is set: every free tag of its pool is posted.
  task feed(int unsigned r);
    idn_cmd live[$];
    while (feeding[r]) begin
      idn_cmd keep[$];
      int unsigned posted;
      foreach (live[i]) begin
        if (live[i].done) env.fw.tag_used.delete(live[i].tag);
        else keep.push_back(live[i]);
      end
      live = keep;
      if (watch_out && live.size() < feed_min_out[r]) feed_min_out[r] = live.size();
      posted = 0;
      for (int unsigned t = r; t < NUM_TAGS && feeding[r]; t += 4) begin
        idn_cmd c;
        if (env.fw.tag_used.exists(t)) continue;
        c = make_ring_cmd();
        c.tag = t;
        c.auto_tag = 0;
        env.fw.tag_used[t] = 1;
        env.fw.post(c, r, 0);
        live.push_back(c);
        posted++;
      end
      if (posted != 0) env.fw.ring_doorbell(r);
      env.wait_cycles(8);
    end
    // The commands still out finish; their tags return to the pool.
    foreach (live[i]) begin
      env.fw.wait_cmd(live[i], 400000);
      env.fw.tag_used.delete(live[i].tag);
    end
  endtask

  // Starts the feeders of the rings in mask.
  task start_feeders(int unsigned mask);
    for (int unsigned r = 0; r < 4; r++) begin
      if (!mask[r]) continue;
      feeding[r] = 1;
      feed_min_out[r] = NUM_TAGS;
      fork
        automatic int unsigned rr = r;
        feed(rr);
      join_none
    end
  endtask

  // Stops every feeder and waits until all commands have completed.
  task stop_feeders(string what);
    foreach (feeding[r]) feeding[r] = 0;
    env.wait_cycles(16);
    env.fw.wait_idle(800000, what);
  endtask

  // Waits until the hand-over log holds n records from index from on (bound core cycles);
  // an error if it never does.
  task wait_hand(int unsigned from, int unsigned n, int unsigned bound, string what);
    int unsigned k;
    k = 0;
    while (idn_dv_cfg_pkg::hand_log.size() < from + n && k < bound) begin
      env.wait_cycles(64);
      k += 64;
    end
    if (idn_dv_cfg_pkg::hand_log.size() < from + n)
      idn_dv_log::error($sformatf(
                        "%s: %s: %0d of %0d descriptors handed over in %0d cycles",
                        name,
                        what,
                        idn_dv_cfg_pkg::hand_log.size() - from,
                        n,
                        bound
                        ));
  endtask

  // The hand-over records from index from until every ring in mask has had k of them:
  // the index after the last of those (the start of a steady window).
  function int unsigned after_each(int unsigned from, int unsigned mask, int unsigned k);
    int unsigned seen[4];
    foreach (seen[r]) seen[r] = 0;
    for (int unsigned i = from; i < idn_dv_cfg_pkg::hand_log.size(); i++) begin
      bit all;
      seen[idn_dv_cfg_pkg::hand_log[i].ring]++;
      all = 1;
      for (int unsigned r = 0; r < 4; r++) if (mask[r] && seen[r] < k) all = 0;
      if (all) return i + 1;
    end
    return idn_dv_cfg_pkg::hand_log.size();
  endfunction

  // Descriptors and charged bytes per ring in records [lo, hi - 1), and the window's
  // cycles, from the cycle of record lo to that of record hi - 1 (so a rate is the bytes
  // of the window over its cycles, each record opening its interval).
  function void window(int unsigned lo, int unsigned hi, output int unsigned n[4],
                       output longint unsigned bytes[4], output longint unsigned cycles);
    foreach (n[r]) begin
      n[r] = 0;
      bytes[r] = 0;
    end
    cycles = 0;
    if (hi <= lo + 1 || hi > idn_dv_cfg_pkg::hand_log.size()) return;
    for (int unsigned i = lo; i + 1 < hi; i++) begin
      n[idn_dv_cfg_pkg::hand_log[i].ring]++;
      bytes[idn_dv_cfg_pkg::hand_log[i].ring] += charge(idn_dv_cfg_pkg::hand_log[i]);
    end
    cycles = idn_dv_cfg_pkg::hand_log[hi-1].at - idn_dv_cfg_pkg::hand_log[lo].at;
  endfunction
endclass
