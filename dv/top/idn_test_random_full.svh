// idn_test_random_full: the random stream of idn_test_random widened to the faults and
// controls of the interface contract, on the seed of the run. Per seed: suspends on
// (CTRL.suspend, opcodes 61h/D2h) on three seeds of four; PHY receive jitter (split groups,
// pauses, pair mode) and transmit credits delayed by up to 12 cycles; random AXI latency
// and backpressure; random NAND timing registers. The stream mixes reads of preloaded
// pages at mixed t with 0..t+1 errors per sector, raw reads, read retries from a random
// first table entry (entries 13..15 wrap to 0), programs, reads and erases sharing one
// block per die (one ring per die, so acceptance order is posting order and the model
// predicts in that order), SLVERR or DECERR on the host data of chosen reads, programs and
// retrying reads, and aborts before the fetch, while queued and during data-out. The
// stream runs in epochs; each epoch ends at a checkpoint: either the block drains, or one
// of its two resets is asserted alone under traffic (rst_ni or hrst_ni, which by the
// contract resets both domains). At a reset every command posted before it has completed
// and been checked, or is dropped with no completion after the reset (a late one is an
// unexpected completion); right after the reset every frame must be free and no tag busy,
// then the firmware programs the registers again and resets every die by descriptor.
// Expected results come from the reference model only. At each checkpoint the read-retry
// feature writes of every die since the last one are checked against the retries the
// model predicted: table entries (retry_first + k) mod 16, once per retry.
class idn_test_random_full extends idn_test_base;
  localparam int unsigned BLK_FLIP = 100;  // blocks 100, 101: reads with injected errors
  localparam int unsigned BLK_CLEAN = 102;  // abort, raw and AXI-error reads (no errors)
  localparam int unsigned BLK_RETRY = 104;  // a fresh page per retrying read
  localparam int unsigned BLK_SHARED = 110;  // programs, reads and erases of one block
  localparam int unsigned BLK_AXI_PROG = 130;  // programs whose host data read fails
  localparam int unsigned SHARED_PAGES = 6;
  localparam int unsigned CLEAN_PAGES = 4;
  localparam int unsigned WATCH_BOUND = 200000;

  typedef struct {
    idn_cmd c;
    bit exact;  // the model's retry count holds (no AXI error, not dropped by a reset)
  } retry_rec_t;

  int unsigned num_cmds = 160;
  int unsigned epochs = 4;
  bit suspend_on;
  int unsigned credit_pct;
  int unsigned page_t[longint unsigned];
  idn_cmd last_cmd[longint unsigned];  // last command posted per die and row
  int unsigned shared_next[NUM_DIES];
  int unsigned shared_t[NUM_DIES][SHARED_PAGES];
  bit shared_dirty[NUM_DIES];
  int unsigned retry_next[NUM_DIES];
  int unsigned axi_prog_next[NUM_DIES];
  retry_rec_t retries[$];
  int unsigned feat_mark[NUM_DIES];
  int unsigned watchers;
  idn_cmd late_aborts[$];  // aborted after posting: ABORTED, or the NAND result and abort_late
  int unsigned n_kind[string];
  int unsigned n_dropped;
  int unsigned n_resets_core;
  int unsigned n_resets_host;

  function new(idn_env env_i);
    super.new(env_i, "random_full");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_random_full t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.tm.randomize_values();
    env.axi.ar_ready_pct = 40 + $urandom % 60;
    env.axi.r_valid_pct  = 40 + $urandom % 60;
    env.axi.w_ready_pct  = 40 + $urandom % 60;
    env.fw.ring_weight   = '{1 + $urandom % 4, 1 + $urandom % 4, 1 + $urandom % 4, 1};
    env.set_die_times(200 + $urandom % 400, 1500 + $urandom % 3000, 2000 + $urandom % 3000);
    env.fw.poll_rb = $urandom % 2;
    env.fw.ring_log2 = '{4, 5, 3, 6};
    env.fw.cpl_log2 = 4;
    env.fw.reap_interval = ($urandom % 2) ? 8 : 300;
    suspend_on = ($urandom % 4) != 0;
    void'($value$plusargs("RF_SUSPEND=%d", suspend_on));
    if (suspend_on) begin
      env.fw.suspend_en = 1;
      env.set_suspend_opcodes(8'h61, 8'hD2);
    end
    env.set_rx_timing($urandom % 30, $urandom % 20, $urandom % 2, 1 + $urandom % 8);
    credit_pct = $urandom % 40;
    // Triage overrides of a seed's draw: +RF_CREDIT_PCT=<n>, +RF_SUSPEND=<0|1>.
    void'($value$plusargs("RF_CREDIT_PCT=%d", credit_pct));
    env.set_tx_credit_delay(credit_pct, 1 + $urandom % 12);
    env.max_cycles = 6000000;
    drain_cycles   = 800000;
    if ($test$plusargs("RANDOM_CMDS")) void'($value$plusargs("RANDOM_CMDS=%d", num_cmds));
  endfunction

  function void count(string kind);
    if (n_kind.exists(kind)) n_kind[kind]++;
    else n_kind[kind] = 1;
  endfunction

  function longint unsigned rkey(int unsigned d, int unsigned block, int unsigned page);
    return idn_ref_model::key(d, idn_ref_model::row_of(block, page));
  endfunction

  // No command of the row is in flight.
  function bit row_idle(int unsigned d, int unsigned block, int unsigned page);
    longint unsigned k;
    k = rkey(d, block, page);
    return !last_cmd.exists(k) || last_cmd[k].done;
  endfunction

  task post(idn_cmd c, int unsigned ring);
    env.fw.post(c, ring, ($urandom % 4) != 0);
    last_cmd[rkey(c.die, c.block, c.page)] = c;
  endtask

  // SLVERR or DECERR on every host buffer segment of c, on reads (program data) or writes
  // (read data).
  function void axi_error_on(idn_cmd c, bit on_read);
    logic [1:0] resp;
    resp = ($urandom % 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    for (int unsigned i = 0; i < c.seg_count; i++)
    env.axi.add_error_range(c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], resp, on_read, !on_read);
    c.expect_axi_error = 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Command kinds.
  // ---------------------------------------------------------------------------------------
  task flip_read(int unsigned d);
    int unsigned k;
    int unsigned blk;
    int unsigned pg;
    int unsigned t;
    int unsigned mask;
    k    = $urandom % 4;
    blk  = BLK_FLIP + (k % 2);
    pg   = k / 2;
    t    = page_t[rkey(d, blk, pg)];
    mask = ($urandom % full_mask()) + 1;
    // Errors only when no earlier command of the page is in flight: the die applies them
    // at its next array read of the page.
    if (row_idle(d, blk, pg)) begin
      for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
        int unsigned e;
        if (!mask[s]) continue;
        e = ($urandom % 10 == 0) ? t + 1 : $urandom % (t + 1);
        env.inject_random(d, idn_ref_model::row_of(blk, pg), s, t, e, 1);
      end
    end
    post(env.new_read(d, blk, pg, mask, t), (d + k) % 4);
    count("read");
  endtask

  // Erase, program of the next page or read of a programmed page of the die's shared
  // block, all through ring d % 4.
  task shared_op(int unsigned d);
    int unsigned pick;
    idn_cmd c;
    pick = $urandom % 10;
    if (shared_dirty[d] || shared_next[d] == SHARED_PAGES || (pick < 2 && shared_next[d] != 0))
    begin
      c = env.new_erase(d, BLK_SHARED);
      shared_next[d] = 0;
      shared_dirty[d] = 0;
      count("shared_erase");
    end else if (pick < 6 || shared_next[d] == 0) begin
      int unsigned t;
      t = T_MIN + $urandom % (T_MAX - T_MIN + 1);
      c = env.new_program(d, BLK_SHARED, shared_next[d], t);
      if ($urandom % 8 == 0) begin
        axi_error_on(c, 1);
        shared_dirty[d] = 1;  // the page's state is not known: erase before the next use
        count("axi_error_program");
      end else begin
        count("shared_program");
      end
      shared_t[d][shared_next[d]] = t;
      shared_next[d]++;
    end else begin
      int unsigned pg;
      pg = $urandom % shared_next[d];
      c  = env.new_read(d, BLK_SHARED, pg, ($urandom % full_mask()) + 1, shared_t[d][pg]);
      count("shared_read");
    end
    post(c, d % 4);
  endtask

  // A read of a fresh page with t+1 errors in one sector on its first reads, retried from
  // a random first entry; a quarter of them get an AXI error on their read data.
  task retry_read(int unsigned d);
    int unsigned pg;
    int unsigned t;
    int unsigned bad_reads;
    int unsigned row;
    retry_rec_t r;
    idn_cmd c;
    pg = retry_next[d];
    retry_next[d]++;
    t   = T_MIN + $urandom % (T_MAX - T_MIN + 1);
    row = idn_ref_model::row_of(BLK_RETRY + 2 * (pg % 2), pg / 2);
    env.preload_page(d, BLK_RETRY + 2 * (pg % 2), pg / 2, t);
    bad_reads = 1 + $urandom % 3;
    env.inject_random(d, row, $urandom % PAGE_SECTORS, t, t + 1, 0, bad_reads);
    c = env.new_read(d, BLK_RETRY + 2 * (pg % 2), pg / 2, full_mask(), t, 0,
                     bad_reads - 1 + $urandom % 3);
    c.retry_first = ($urandom % 2) ? 13 + $urandom % 3 : $urandom % 16;
    r.c = c;
    r.exact = 1;
    if ($urandom % 4 == 0) begin
      axi_error_on(c, 0);
      r.exact = 0;
      count("axi_error_retry");
    end else begin
      count("retry_read");
    end
    retries.push_back(r);
    post(c, d % 4);
  endtask

  // A page of block 102 with no command in flight, or -1.
  function int pick_clean(int unsigned d);
    int unsigned p0;
    p0 = $urandom % CLEAN_PAGES;
    for (int unsigned i = 0; i < CLEAN_PAGES; i++) begin
      if (row_idle(d, BLK_CLEAN, (p0 + i) % CLEAN_PAGES)) return (p0 + i) % CLEAN_PAGES;
    end
    return -1;
  endfunction

  function idn_cmd clean_read(int unsigned d, int unsigned pg, bit raw = 0, bit whole = 0);
    return env.new_read(
        d,
        BLK_CLEAN,
        pg,
        whole ? full_mask() : ($urandom % full_mask()) + 1,
        raw ? T_MIN : page_t[rkey(
            d, BLK_CLEAN, pg
        )],
        raw
    );
  endfunction

  static function bit has_row(const ref int unsigned rows[$], input int unsigned row);
    foreach (rows[i]) if (rows[i] == row) return 1;
    return 0;
  endfunction

  // Abort while the die reads out the victim's page: the row is the victim's alone (no
  // other command of it in flight), so the die's data-out of that row is the victim's and
  // the victim has not completed when the abort is written. The die's page register may
  // still hold the row from an earlier read of it, with its column past col: the data-out
  // counts only after an array read of the row that started since the victim was posted.
  task watch_dout(idn_cmd c, int unsigned col);
    int unsigned n;
    int unsigned mark;
    idn_nand_die die;
    int unsigned row;
    bit hit;
    die  = env.dies[c.die];
    row  = idn_ref_model::row_of(c.block, c.page);
    mark = die.arr_log.size();
    n    = 0;
    hit  = 0;
    while (!c.done && n < WATCH_BOUND) begin
      if (die.arr_op == idn_nand_die::ARR_NONE && die.out_mode == idn_nand_die::OUT_DATA &&
          die.preg_valid && has_row(
              die.preg_rows, row
          ) && die.col >= col && die.touched(
              row, mark
          )) begin
        hit = 1;
        break;
      end
      env.wait_cycles(1);
      n++;
    end
    if (hit && !c.done) begin
      late_aborts.push_back(c);
      c.abort_asked = 1;
      env.apb.write(REG_ABORT, c.tag);
      env.cov.sample_event(idn_coverage::EV_ABORT);
      count("abort_data_out_hit");
    end
    watchers--;
  endtask

  task abort_after(idn_cmd c, int unsigned cycles);
    env.wait_cycles(cycles);
    // A read ends no sooner than the die's tR after its fetch: not done yet.
    if (!c.done) begin
      late_aborts.push_back(c);
      c.abort_asked = 1;
      env.apb.write(REG_ABORT, c.tag);
      env.cov.sample_event(idn_coverage::EV_ABORT);
    end
    watchers--;
  endtask

  task clean_op(int unsigned d, int unsigned pick);
    int pg;
    idn_cmd c;
    pg = pick_clean(d);
    if (pg < 0) begin
      flip_read(d);
      return;
    end
    case (pick)
      0: begin  // raw read
        post(clean_read(d, pg, 1), (d + 1) % 4);
        count("raw_read");
      end
      1: begin  // AXI error on the read data
        c = clean_read(d, pg);
        axi_error_on(c, 0);
        post(c, (d + 2) % 4);
        count("axi_error_read");
      end
      2: begin  // abort before the fetch: written before the descriptor is posted
        c = clean_read(d, pg);
        env.fw.alloc_tag(c);
        c.auto_tag = 0;
        env.model.abort_not_in_flight(c.tag);
        env.apb.write(REG_ABORT, c.tag);
        env.cov.sample_event(idn_coverage::EV_ABORT);
        post(c, (d + 3) % 4);
        c.auto_tag = 1;  // the firmware frees the tag at the completion
        count("abort_before_fetch");
      end
      3: begin  // abort soon after posting: before the fetch, in the tag table or queued
        c = clean_read(d, pg);
        c.note = "late abort";
        post(c, d % 4);
        c.st_allowed.push_back(ST_ABORTED);
        env.fw.ring_doorbell(d % 4);
        watchers++;
        fork
          abort_after(c, $urandom % 150);
        join_none
        count("abort_queued");
      end
      default: begin  // abort during data-out
        c = clean_read(d, pg, 0, 1);
        c.note = "late abort";
        post(c, d % 4);
        env.fw.ring_doorbell(d % 4);
        watchers++;
        fork
          watch_dout(c, 1 + $urandom % (sector_col(PAGE_SECTORS, c.t) - 2));
        join_none
        count("abort_data_out");
      end
    endcase
  endtask

  task one_cmd();
    int unsigned kind;
    int unsigned d;
    kind = $urandom % 100;
    d = $urandom % NUM_DIES;
    if (kind < 36) flip_read(d);
    else if (kind < 58) shared_op(d);
    else if (kind < 66) retry_read(d);
    else if (kind < 70) clean_op(d, 0);
    else if (kind < 76) clean_op(d, 1);
    else if (kind < 82) begin
      idn_cmd c;
      int unsigned pg;
      pg = axi_prog_next[d];
      axi_prog_next[d]++;
      c = env.new_program(d, BLK_AXI_PROG + (pg % 2), pg / 2,
                          T_MIN + $urandom % (T_MAX - T_MIN + 1));
      axi_error_on(c, 1);
      post(c, $urandom % 4);
      count("axi_error_program");
    end else if (kind < 87) clean_op(d, 2);
    else if (kind < 93) clean_op(d, 3);
    else clean_op(d, 4);
    if ($urandom % 8 == 0) env.wait_cycles($urandom % 2000);
  endtask

  // ---------------------------------------------------------------------------------------
  // Checkpoints.
  // ---------------------------------------------------------------------------------------
  task wait_watchers();
    int unsigned n;
    n = 0;
    while (watchers != 0 && n < WATCH_BOUND + 1000) begin
      env.wait_cycles(16);
      n += 16;
    end
    if (watchers != 0)
      idn_dv_log::error($sformatf("random_full: %0d abort watchers still running", watchers));
  endtask

  // The retry feature writes of each die since the last checkpoint: every retry the model
  // predicted (exact) writes table entry (retry_first + k) mod 16 once; a read that ended
  // with an AXI error or was dropped by a reset may have written a prefix of its entries;
  // the default is not counted; any other value is an error.
  function void check_feats();
    int unsigned need[int unsigned][logic [31:0]];
    int unsigned may [int unsigned][logic [31:0]];
    foreach (retries[i]) begin
      idn_cmd c;
      int unsigned n;
      bit exact;
      c = retries[i].c;
      exact = retries[i].exact && c.done && c.check_retries;
      n = exact ? c.exp_retries : c.retry_max;
      for (int unsigned k = 0; k < n; k++) begin
        logic [31:0] v;
        v = env.fw.retry_table[(c.retry_first+k)%16];
        if (exact) need[c.die][v]++;
        else may[c.die][v]++;
      end
      if (exact && c.exp_retries != 0) env.cov.sample_event(idn_coverage::EV_RETRY_FEAT);
    end
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      idn_nand_die die;
      die = env.dies[d];
      for (int unsigned i = feat_mark[d]; i < die.feat_log.size(); i++) begin
        logic [31:0] v;
        v = die.feat_log[i].value;
        if (die.feat_log[i].addr != env.fw.retry_feat_addr) begin
          idn_dv_log::error($sformatf(
                            "random_full: die %0d feature write to %h", d, die.feat_log[i].addr));
          continue;
        end
        if (v == env.fw.retry_default) continue;
        if (need.exists(d) && need[d].exists(v) && need[d][v] != 0) need[d][v]--;
        else if (may.exists(d) && may[d].exists(v) && may[d][v] != 0) may[d][v]--;
        else
          idn_dv_log::error(
              $sformatf("random_full: die %0d retry feature value %h that no retry asked for", d, v
              ));
      end
      feat_mark[d] = die.feat_log.size();
      if (need.exists(d))
        foreach (need[d][v])
        if (need[d][v] != 0)
          idn_dv_log::error(
              $sformatf(
              "random_full: die %0d: %0d retry feature writes of %h missing", d, need[d][v], v));
    end
    retries.delete();
  endfunction

  // A read aborted after posting completes ABORTED (only while queued: a read aborted
  // during its data-out has ABORTED out of its allowed statuses) or with its NAND result
  // and abort_late.
  function void check_late_aborts();
    foreach (late_aborts[i]) begin
      idn_cmd c;
      c = late_aborts[i];
      if (c.done && c.cpl.status != ST_ABORTED && c.cpl.abort_late !== 1'b1)
        idn_dv_log::error(
            $sformatf(
            "random_full: %s: aborted, completed %h without abort_late", c.describe(), c.cpl.status
            ));
    end
    late_aborts.delete();
  endfunction

  task drain_checkpoint(int unsigned e);
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    env.fw.wait_idle(1600000, $sformatf("at the end of epoch %0d", e));
    wait_watchers();
    env.check_resources($sformatf("after epoch %0d", e));
    env.axi.clear_error_ranges();
    check_feats();
    check_late_aborts();
  endtask

  // One reset pin alone under traffic. The commands still pending are dropped; what they
  // may have left on the flash is forgotten by the model and the test: interrupted
  // programs' pages, the shared blocks of dies with a pending erase or program, and every
  // injected error (a dropped read may not have consumed its own).
  task reset_checkpoint(int unsigned e);
    bit core;
    int unsigned pending;
    core = $urandom % 2;
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    env.wait_cycles(500 + $urandom % 6000);
    wait_watchers();
    pending = env.sb.pending.size();
    idn_dv_log::info($sformatf(
                     "random_full: epoch %0d: %s reset alone with %0d of %0d commands pending",
                     e,
                     core ? "core (rst_ni)" : "host (hrst_ni)",
                     pending,
                     env.fw.n_posted
                     ));
    env.fw.reaper_on = 0;
    env.reset_domain(core, 20 + $urandom % 40);
    env.cov.sample_event(idn_coverage::EV_RESET_TRAFFIC);
    if (core) n_resets_core++;
    else n_resets_host++;
    n_dropped += pending;
    foreach (env.sb.pending[k]) begin
      idn_cmd c;
      c = env.sb.pending[k];
      if (c.opcode == DESC_OP_PROGRAM || c.opcode == DESC_OP_ERASE) begin
        if (c.block == BLK_SHARED) shared_dirty[c.die] = 1;
        if (c.opcode == DESC_OP_PROGRAM)
          env.model.forget_page(c.die, idn_ref_model::row_of(c.block, c.page));
      end
    end
    foreach (retries[i]) if (!retries[i].c.done) retries[i].exact = 0;
    check_late_aborts();
    env.model.flips.delete();
    foreach (env.dies[i]) env.dies[i].flips.delete();
    env.axi.clear_error_ranges();
    // Every tag and frame is back at its reset state at once.
    env.check_resources($sformatf("right after the reset of epoch %0d", e));
    env.fw.reset_state();
    last_cmd.delete();
    env.fw.configure();
    for (int unsigned d = 0; d < NUM_DIES; d++) env.fw.post(env.new_reset(d), d % 4);
    env.fw.wait_idle(400000, $sformatf("after the die resets of epoch %0d", e));
    check_feats();
  endtask

  virtual task body();
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        int unsigned t;
        t = T_MIN + $urandom % (T_MAX - T_MIN + 1);
        env.preload_page(d, BLK_FLIP + (k % 2), k / 2, t);
        page_t[rkey(d, BLK_FLIP+(k%2), k/2)] = t;
      end
      for (int unsigned k = 0; k < CLEAN_PAGES; k++) begin
        int unsigned t;
        t = T_MIN + $urandom % (T_MAX - T_MIN + 1);
        env.preload_page(d, BLK_CLEAN, k, t);
        page_t[rkey(d, BLK_CLEAN, k)] = t;
      end
      shared_dirty[d] = 1;  // erased first
    end
    for (int unsigned e = 0; e < epochs; e++) begin
      for (int unsigned i = 0; i < num_cmds / epochs; i++) one_cmd();
      if (e + 1 < epochs && (e == 1 || $urandom % 2)) reset_checkpoint(e);
      else drain_checkpoint(e);
    end
    // Read back every page of the shared blocks that is known.
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      if (shared_dirty[d]) continue;
      for (int unsigned pg = 0; pg < shared_next[d]; pg++)
      post(env.new_read(d, BLK_SHARED, pg, full_mask(), shared_t[d][pg]), d % 4);
    end
    env.fw.wait_idle(800000, "after the read-back");
    $display(
        "%s",
        $sformatf(
            "random_full: suspend %0d, credit delay %0d%%, resets core %0d host %0d, %0d dropped",
            suspend_on, credit_pct, n_resets_core, n_resets_host, n_dropped));
    foreach (n_kind[k]) $display("random_full: %s %0d", k, n_kind[k]);
  endtask
endclass
