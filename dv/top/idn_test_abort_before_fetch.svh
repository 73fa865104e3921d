// idn_test_abort_before_fetch: aborts before fetch. An abort of a tag that is not yet in the
// tag table is held for the tag and applied when its descriptor is accepted: the command
// completes ST_ABORTED (no abort_late), its die runs nothing for it and a read's host
// buffer keeps its fill pattern. Timings, each with a read, a program and an erase:
// (a) abort written before the doorbell; (b) after the doorbell with every read address
// refused (before the fetch); (c) with the descriptor's read burst accepted and held
// (descriptor in flight); (d) right after the doorbell with a 300-cycle AXI latency.
// REG_STAT_ABORT_MISS (2A4h) counts only aborts that can be neither applied nor held: a
// tag aborted three times before its descriptor adds two; an abort of a command already
// queued (applied) and a held one add none; the count is compared with the reference
// model's. Afterwards every tag used runs a plain read (the pending aborts were cleared
// when applied), the refused program's page reads ERASED and the erased block still holds
// its data.
class idn_test_abort_before_fetch extends idn_test_base;
  localparam longint unsigned RING_LO = 64'h0000_1000_0000;  // the firmware's rings
  localparam longint unsigned RING_HI = 64'h0000_1040_0000;

  int unsigned tags_used[$];

  function new(idn_env env_i);
    super.new(env_i, "abort_before_fetch");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_abort_before_fetch t;
    t = new(env_i);
    return t;
  endfunction

  local task read_miss(output logic [31:0] v);
    env.apb.read(REG_STAT_ABORT_MISS, v);
  endtask

  // The command takes a tag now (the firmware knows it before posting).
  local task take_tag(idn_cmd c);
    env.fw.alloc_tag(c);
    c.auto_tag = 0;
    tags_used.push_back(c.tag);
  endtask

  local task abort_write(int unsigned tag);
    env.apb.write(REG_ABORT, tag);
    env.cov.sample_event(idn_coverage::EV_ABORT);
  endtask

  local task finish(idn_cmd c, string what);
    env.fw.wait_cmd(c, 200000);
    if (c.done && c.cpl.abort_late !== 1'b0)
      idn_dv_log::error($sformatf("abort_before_fetch: %s: abort_late set", what));
    env.fw.tag_used.delete(c.tag);
  endtask

  // One command aborted with the given timing.
  local task one(idn_cmd c, int unsigned ring, int unsigned timing, string what);
    int unsigned n;
    take_tag(c);
    env.model.abort_not_in_flight(c.tag);
    case (timing)
      0: begin
        abort_write(c.tag);
        env.fw.post(c, ring);
      end
      1: begin
        env.axi.ar_stall = 1;
        env.fw.post(c, ring);
        abort_write(c.tag);
        env.wait_cycles(200);
        env.axi.ar_stall = 0;
      end
      2: begin
        env.axi.r_hold_lo = RING_LO;
        env.axi.r_hold_hi = RING_HI;
        env.axi.r_hold = 1;
        n = env.axi.r_hold_seen;
        env.fw.post(c, ring);
        for (int unsigned w = 0; w < 20000 && env.axi.r_hold_seen == n; w++) env.wait_cycles(1);
        if (env.axi.r_hold_seen == n)
          idn_dv_log::error("abort_before_fetch: the descriptor's read never came");
        abort_write(c.tag);
        env.wait_cycles(200);
        env.axi.r_hold = 0;
      end
      default: begin
        env.axi.fixed_lat = 1;
        env.axi.lat_fixed = 300;
        env.fw.post(c, ring);
        abort_write(c.tag);
        env.wait_cycles(800);
        env.axi.fixed_lat = 0;
      end
    endcase
    finish(c, what);
  endtask

  virtual task body();
    logic [31:0] miss0;
    logic [31:0] miss1;
    int unsigned d;
    int unsigned b;
    idn_cmd c;
    idn_cmd q;
    idn_cmd slow;
    string names[4] = '{
        "before the doorbell",
        "before the fetch",
        "descriptor in flight",
        "right after the doorbell"
    };
    env.sb.check_op_count  = 1;
    env.sb.check_no_die_op = 1;
    read_miss(miss0);
    if (miss0 != 0)
      idn_dv_log::error($sformatf("abort_before_fetch: REG_STAT_ABORT_MISS %0d after reset", miss0
                        ));
    for (int unsigned t = 0; t < 4; t++) begin
      d = (t * DIES_PER_CH + t) % NUM_DIES;
      b = 300 + 4 * t;
      env.preload_page(d, b, 0, T_MIN);
      env.preload_page(d, b + 2, 0, T_MIN);
      one(env.new_read(d, b, 0, full_mask(), T_MIN), t, t, {"read, ", names[t]});
      one(env.new_program(d, b, 1, T_MIN), (t + 1) % 4, t, {"program, ", names[t]});
      one(env.new_erase(d, b + 2), (t + 2) % 4, t, {"erase, ", names[t]});
    end
    // Misses: a tag aborted three times before its descriptor (two misses), then posted.
    d = 1 % NUM_DIES;
    env.preload_page(d, 340, 0, T_MIN);
    c = env.new_read(d, 340, 0, full_mask(), T_MIN);
    take_tag(c);
    for (int unsigned i = 0; i < 3; i++) begin
      env.model.abort_not_in_flight(c.tag);
      abort_write(c.tag);
    end
    env.fw.post(c, 0);
    finish(c, "read aborted three times before its doorbell");
    // An abort of a command already queued is applied, not a miss.
    env.preload_page(d, 342, 0, T_MIN);
    env.preload_page(d, 344, 0, T_MIN);
    env.dies[d].t_r = 12000;
    slow = env.new_read(d, 342, 0, full_mask(), T_MIN);
    env.fw.post(slow, 1);
    env.wait_cycles(1500);
    q = env.new_read(d, 344, 0, full_mask(), T_MIN);
    env.fw.post(q, 2);
    q.st_allowed.delete();
    q.st_allowed.push_back(ST_ABORTED);
    q.check_masks   = 0;
    q.check_counts  = 0;
    q.check_retries = 0;
    env.wait_cycles(1000);
    q.abort_asked = 1;
    abort_write(q.tag);
    env.fw.wait_idle(200000, "after the abort of a queued read");
    env.dies[d].t_r = 300;
    read_miss(miss1);
    if (miss1 - miss0 != env.model.exp_abort_miss)
      idn_dv_log::error($sformatf(
                        "abort_before_fetch: REG_STAT_ABORT_MISS counted %0d, expected %0d",
                        miss1 - miss0,
                        env.model.exp_abort_miss
                        ));
    else
      idn_dv_log::info($sformatf("abort_before_fetch: %0d aborts missed, as expected", miss1 - miss0
                       ));
    if (env.model.abort_pending.size() != 0)
      idn_dv_log::error("abort_before_fetch: the test left an abort pending");
    // Every tag used runs again (no abort left pending), the refused program's page reads
    // ERASED, the erased block still holds its data.
    foreach (tags_used[i]) begin
      c = env.new_read(1 % NUM_DIES, 340, 0, full_mask(), T_MIN);
      c.tag = tags_used[i];
      c.auto_tag = 0;
      env.fw.post(c, i % 4);
      env.fw.wait_cmd(c, 200000);
    end
    for (int unsigned t = 0; t < 4; t++) begin
      d = (t * DIES_PER_CH + t) % NUM_DIES;
      b = 300 + 4 * t;
      env.fw.post(env.new_read(d, b, 1, full_mask(), T_MIN), t);
      env.fw.post(env.new_read(d, b + 2, 0, full_mask(), T_MIN), t);
    end
  endtask
endclass
