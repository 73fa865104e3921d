// idn_test_order_insert_event: block-order inserts in the cycle of a chain event of another
// block. The front end accepts a burst's descriptors at least nine cycles apart and inserts
// each two cycles after its acceptance, while a command that waits for nothing is linked,
// and leaves its chain, five cycles after its acceptance, so two commands of one burst
// never meet that way; the events that can fall in an insert's cycle are releases and the
// links of parked commands. Each round builds both: on die dy, block Y gets a program whose
// host data the AXI model holds (so it heads Y's chain unlinked) and erases of Y parked
// behind it; on die dz (its tR raised), block Z gets a long-pending read, then a burst of
// reads of Z and a program of Z, each inserted behind Z's pending youngest command. When
// the held data is let go (at an offset from the burst's doorbell that the rounds sweep),
// the program links and leaves and every parked erase of Y follows, one link and one exit
// every four cycles, over the cycles in which the burst's commands are inserted. Each
// insert's predecessor must be Z's youngest pending command in every such cycle: a wrong
// one leaves it unreleased (the wait for idle times out), links it out of acceptance
// order, or corrupts Z's chain for the commands after it. The reference model predicts
// every command in acceptance order: the scoreboard checks every read's data and status
// and each command's array operations on its row, and the die model's log of array
// operations on Y and Z must equal the model's acceptance order.
// Round 0 measures the offsets with its doorbell after the cascade: CAL_W cycles after the
// release, or later if the cascade has not come by then (a datacenter page takes longer to
// fetch and encode than CAL_W); a later round whose cascade moved by more than four times
// the sweep's span sets the offsets of the rounds after it. The sweep ends once HITS_DONE
// inserts have fallen in a chain exit's cycle (each such round is checked like every
// other); every round after the first adds one cycle of offset, so the rounds run do not
// repeat an alignment.
class idn_test_order_insert_event extends idn_test_base;
  typedef struct {
    int unsigned die;
    int unsigned block;
  } blk_t;

  localparam int unsigned SWEEP = 24;  // rounds after the first, one cycle of offset each
  localparam int unsigned ROUNDS = 1 + SWEEP;
  localparam int CAL_W = 1600;  // round 0: doorbell after the cascade
  localparam int unsigned CAL_MAX = 40000;  // round 0: longest wait for the cascade
  localparam int unsigned HITS_DONE = 3;  // inserts in an exit's cycle that end the sweep
  localparam int unsigned Z_TR = 5000;
  localparam int unsigned Y_ERASES = 6;
  localparam int unsigned Z_BURST = 7;

  blk_t used[$];
  // Measured in round 0 (idn_dv_order_probe): core cycles from the release of the held
  // data to the first chain event of the cascade, and from the doorbell to each insert.
  int cas_off;
  int ins_off[$];

  function new(idn_env env_i);
    super.new(env_i, "order_insert_event");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_order_insert_event t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    // A fixed AXI latency, so that the offsets measured in round 0 hold in later rounds.
    env.axi.fixed_lat = 1;
    env.axi.lat_fixed = 8;
    // Short array times: the erases of Y run one after another on the die.
    env.set_die_times(300, 900, 1500);
    env.max_cycles = 2000000;
  endfunction

  local function void use_block(int unsigned d, int unsigned b);
    blk_t x;
    x.die   = d;
    x.block = b;
    used.push_back(x);
  endfunction

  // Round 0's offsets: the cascade is the first run of three chain events four cycles
  // apart after the release; the inserts are those after the doorbell.
  // Core cycles from t_rel to the cascade (the first run of three chain events four cycles
  // apart after t_rel), or -1.
  local function int cascade_at(longint unsigned t_rel);
    longint unsigned ev[$];
    foreach (idn_dv_cfg_pkg::order_evt_at[i])
    if (idn_dv_cfg_pkg::order_evt_at[i] > t_rel) ev.push_back(idn_dv_cfg_pkg::order_evt_at[i]);
    for (int i = 0; i + 2 < ev.size(); i++) begin
      if (ev[i+1] == ev[i] + 4 && ev[i+2] == ev[i] + 8) return int'(ev[i] - t_rel);
    end
    return -1;
  endfunction

  // Round 0's offsets: the cascade is the first run of three chain events four cycles
  // apart after the release; the inserts are those after the doorbell.
  local function void measure(longint unsigned t_rel, longint unsigned t_db, output int m_cas,
                              ref int m_ins[$]);
    string ins_s;
    m_ins.delete();
    m_cas = cascade_at(t_rel);
    foreach (idn_dv_cfg_pkg::order_ins_at[i])
    if (idn_dv_cfg_pkg::order_ins_at[i] > t_db)
      m_ins.push_back(int'(idn_dv_cfg_pkg::order_ins_at[i] - t_db));
    foreach (m_ins[i]) ins_s = {ins_s, $sformatf(" %0d", m_ins[i])};
    idn_dv_log::info($sformatf(
                     "order_insert_event: measured: cascade at %0d, inserts at%s", m_cas, ins_s));
  endfunction

  local function void calibrate(longint unsigned t_rel, longint unsigned t_db);
    measure(t_rel, t_db, cas_off, ins_off);
    if (cas_off < 0 || ins_off.size() == 0)
      idn_dv_log::error($sformatf(
                        "order_insert_event: round 0 found no %s",
                        (cas_off < 0) ? "cascade of chain events" : "insert behind a tail"
                        ));
    else
      idn_dv_log::info($sformatf(
                       {
                         "order_insert_event: cascade %0d cycles after the release, %0d inserts",
                         " from %0d cycles after the doorbell"
                       },
                       cas_off,
                       ins_off.size(),
                       ins_off[0]
                       ));
  endfunction

  local task round(int unsigned r);
    int unsigned dy;
    int unsigned dz;
    int unsigned y;
    int unsigned z;
    int unsigned t_r_save;
    int unsigned hits0;
    int w;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned t_rel;
    longint unsigned t_db;
    idn_cmd p0;
    dy = r % NUM_DIES;
    dz = (r + 1) % NUM_DIES;
    y  = 400 + 2 * r;
    z  = 401 + 2 * r;
    use_block(dy, y);
    use_block(dz, z);
    for (int unsigned p = 0; p <= Z_BURST; p++) env.preload_page(dz, z, p, T_MIN);
    t_r_save = env.dies[dz].t_r;
    env.dies[dz].t_r = Z_TR;
    // Z's head: a read that stays pending through the cascade and the inserts.
    env.fw.post(env.new_read(dz, z, 0, full_mask(), T_MIN), 0);
    // Y's head: a program whose host data is held, then erases of Y parked behind it.
    p0 = env.new_program(dy, y, 0, T_MIN);
    lo = p0.seg_addr[0];
    hi = p0.seg_addr[0] + p0.seg_len[0];
    for (int unsigned i = 1; i < p0.seg_count; i++) begin
      if (p0.seg_addr[i] < lo) lo = p0.seg_addr[i];
      if (p0.seg_addr[i] + p0.seg_len[i] > hi) hi = p0.seg_addr[i] + p0.seg_len[i];
    end
    env.axi.r_hold_lo = lo;
    env.axi.r_hold_hi = hi;
    env.axi.r_hold = 1;
    env.fw.post(p0, 1);
    for (int unsigned i = 0; i < Y_ERASES; i++) env.fw.post(env.new_erase(dy, y), 1);
    env.wait_cycles(600);
    // The burst of Z, posted without its doorbell: reads of its preloaded pages and, in its
    // middle, a program of a fresh page (held behind the reads, parked until Z's head
    // leaves).
    for (int unsigned i = 1; i <= Z_BURST; i++) begin
      if (i == Z_BURST / 2 + 1) env.fw.post(env.new_program(dz, z, 40 + r % 8, T_MIN), 2, 0);
      else env.fw.post(env.new_read(dz, z, i, full_mask(), T_MIN), 2, 0);
    end
    // The doorbell at offset w from the release of the held data: in round 0 well after the
    // cascade (the offsets are measured then, the descriptor fetch meeting no data fetch),
    // in round r > 0 so that the burst's first inserts fall on the cascade, one cycle
    // later per round over the span of the cascade.
    w = CAL_W;
    if (r > 0 && cas_off >= 0 && ins_off.size() != 0)
      w = cas_off - ins_off[0] - SWEEP / 2 + int'(r) - 1;
    idn_dv_cfg_pkg::order_ins_at.delete();
    idn_dv_cfg_pkg::order_evt_at.delete();
    hits0 = idn_dv_cfg_pkg::order_ins_on_exit;
    if (w >= 0) begin
      env.axi.r_hold = 0;
      t_rel = idn_dv_cfg_pkg::order_cycle;
      env.wait_cycles(w);
      // Round 0: the doorbell only after the cascade.
      if (r == 0) begin
        int unsigned n;
        n = 0;
        while (cascade_at(
            t_rel
        ) < 0 && n < CAL_MAX) begin
          env.wait_cycles(1);
          n++;
        end
        if (n != 0) env.wait_cycles(CAL_W / 4);
        w = int'(idn_dv_cfg_pkg::order_cycle - t_rel);
      end
      t_db = idn_dv_cfg_pkg::order_cycle;
      env.fw.ring_doorbell(2);
    end else begin
      t_db = idn_dv_cfg_pkg::order_cycle;
      env.fw.ring_doorbell(2);
      env.wait_cycles(-w - int'(idn_dv_cfg_pkg::order_cycle - t_db));
      env.axi.r_hold = 0;
      t_rel = idn_dv_cfg_pkg::order_cycle;
    end
    env.wait_cycles(200);
    env.dies[dz].t_r = t_r_save;
    env.fw.wait_idle(400000, $sformatf("after round %0d", r));
    if (r == 0) calibrate(t_rel, t_db);
    else begin
      int c;
      int o [$];
      measure(t_rel, t_db, c, o);
      if (c < 0)
        idn_dv_log::error($sformatf("order_insert_event: round %0d had no cascade of chain exits", r
                          ));
      // A cascade far from round 0's (datacenter, seed 1: 1,264 cycles after the release in
      // round 0, 640 to 644 in the next rounds) sets the offsets of the rounds after it; a
      // run found past 2 * CAL_W is a later group of chain events, not the cascade.
      if (c >= 0 && c < 2 * CAL_W && o.size() != 0 &&
          (c > cas_off + 4 * int'(SWEEP) || c + 4 * int'(SWEEP) < cas_off)) begin
        idn_dv_log::info(
            $sformatf(
            "order_insert_event: cascade moved from %0d to %0d cycles: offsets reset", cas_off, c));
        cas_off = c;
        ins_off = o;
      end
    end
    idn_dv_log::info($sformatf(
                     {
                       "order_insert_event: round %0d: doorbell %0d cycles after the release,",
                       " %0d inserts in a chain exit's cycle"
                     },
                     r,
                     w,
                     idn_dv_cfg_pkg::order_ins_on_exit - hits0
                     ));
  endtask

  local function void check_order();
    int unsigned n;
    n = 0;
    foreach (used[i]) begin
      string want;
      string got;
      longint unsigned k;
      k = idn_ref_model::block_key(used[i].die, used[i].block);
      want = env.model.exp_block_ops.exists(k) ? env.model.exp_block_ops[k] : "";
      got = env.dies[used[i].die].block_ops(used[i].block);
      if (want.len() == 0)
        idn_dv_log::error("order_insert_event: the model predicted nothing for a block");
      if (got != want)
        idn_dv_log::error($sformatf(
                          "order_insert_event: die %0d block %0d ran \"%s\", model order \"%s\"",
                          used[i].die,
                          used[i].block,
                          got,
                          want
                          ));
      else n++;
    end
    idn_dv_log::info($sformatf(
                     "order_insert_event: %0d of %0d blocks in acceptance order", n, used.size()));
  endfunction

  virtual task body();
    // The erases of Y run on one row, so the count of each command's array operations on
    // its row would count the others': the block-order log below checks them instead.
    env.sb.check_op_count = 0;
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      round(r);
      if (idn_dv_cfg_pkg::order_ins_on_exit >= HITS_DONE) break;
    end
    check_order();
    // The test is void unless its case happened.
    if (idn_dv_cfg_pkg::order_ins_on_exit == 0)
      idn_dv_log::error("order_insert_event: no insert fell in a chain exit's cycle");
  endtask
endclass
