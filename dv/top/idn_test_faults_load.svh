// idn_test_faults_load: fault kinds of the campaign at the host side, under load (the
// campaign, its rounds and its tally are in idn_test_faults). Expected outcomes from the
// faults and recovery chapter and the interface contract:
//   core_reset_traffic, host_reset_traffic  rst_ni or hrst_ni alone, asserted for 1..40
//       cycles at a random cycle under reads and programs: every tag, frame and credit back
//       at reset, nothing in flight completes, the reads posted afterwards succeed
//   doorbell_storm   reads posted on every ring without doorbells, then 20..59 doorbell
//       writes in a random ring order, each a tail between the last one written and the
//       ring's tail, repeats included: each read completes once, no ERR_DOORBELL
//   sq_full          twelve reads through ring 1 of four entries (three usable) in one
//       burst, so the firmware waits on a full ring: each completes once (the four-entry
//       ring only with +FAULT_KIND=sq_full; otherwise ring 1 keeps its size)
//   cq_full          the firmware stops reaping while twelve reads complete into a
//       completion ring of eight entries (with +FAULT_KIND=cq_full): the block holds the
//       completions that do not fit, none overwritten or lost, until the head moves
//   desc_corrupt_load  corrupted descriptors (opcode, die, block, t, mask) among valid
//       reads on every ring: each completes once with the code the model predicts
//   abort_program_early  a program whose host data is held in the AXI model, aborted
//       before its copy ends: ST_ABORTED, no array operation on its die, frame returned
//   slverr_after_retry_start  SLVERR armed on a read's host buffer only after its die took
//       the retry's feature write: ST_AXI_ERROR with retries >= 1 in the completion
//   axi_no_response_read  the AXI model never answers the reads of a program's host data
//       (REG_TIMEOUT_AXI 2,000): ST_AXI_TIMEOUT, the late data dropped when it is released
//   axi_no_response_write  the AXI model never answers the writes of a read's data to its
//       host buffer (REG_TIMEOUT_AXI 2,000): ST_AXI_TIMEOUT, the reads beside it exact; the
//       withheld responses are given at the end of the round (the block drops them as late
//       and their write IDs come back for the next rounds)
class idn_test_faults_load extends idn_test_faults;
  localparam int unsigned SQ_FULL_LOG2 = 2;
  localparam int unsigned CQ_FULL_LOG2 = 3;
  localparam int unsigned AXI_TIMEOUT_CYCLES = 2000;

  function new(idn_env env_i);
    super.new(env_i);
  endfunction

  virtual function void setup();
    super.setup();
    if (only_kind == "sq_full") env.fw.ring_log2[1] = SQ_FULL_LOG2;
    if (only_kind == "cq_full") env.fw.cpl_log2 = CQ_FULL_LOG2;
  endfunction

  virtual function void fault_kinds(ref string kinds[$]);
    super.fault_kinds(kinds);
    kinds.push_back("core_reset_traffic");
    kinds.push_back("host_reset_traffic");
    kinds.push_back("doorbell_storm");
    kinds.push_back("sq_full");
    kinds.push_back("cq_full");
    kinds.push_back("desc_corrupt_load");
    kinds.push_back("abort_program_early");
    kinds.push_back("slverr_after_retry_start");
    kinds.push_back("axi_no_response_read");
    kinds.push_back("axi_no_response_write");
  endfunction

  virtual task run_kind(string kind, int unsigned k, output int unsigned d);
    case (kind)
      "core_reset_traffic", "host_reset_traffic": begin
        reset_which = (kind == "core_reset_traffic") ? 1 : 2;
        k_reset_traffic(d);
        reset_which = 0;
      end
      "doorbell_storm": k_doorbell_storm(d);
      "sq_full": k_sq_full(d);
      "cq_full": k_cq_full(d);
      "desc_corrupt_load": k_desc_corrupt(k, d);
      "abort_program_early": k_abort_program_early(d);
      "slverr_after_retry_start": k_slverr_after_retry(k, d);
      "axi_no_response_read": k_axi_no_response(d);
      "axi_no_response_write": k_axi_no_response_write(d);
      default: super.run_kind(kind, k, d);
    endcase
  endtask

  // A read of a fresh page of die di, posted on ring r.
  task post_read(int unsigned di, int unsigned blk, int unsigned pg, int unsigned r, bit victim,
                 bit doorbell = 1);
    env.preload_page(di, blk, pg, T_MIN);
    post(env.new_read(di, blk, pg, full_mask(), T_MIN), r, victim, doorbell);
  endtask

  task expect_no_cause(int unsigned bitn, string kind);
    logic [31:0] v;
    env.apb.read(REG_ERR_CAUSE, v);
    if (v[bitn]) begin
      round_wrong++;
      idn_dv_log::error($sformatf("faults: %s: REG_ERR_CAUSE %h has bit %0d set", kind, v, bitn));
      env.apb.write(REG_ERR_CAUSE, 1 << bitn);
    end
  endtask

  task k_doorbell_storm(output int unsigned d);
    int unsigned blk;
    int unsigned n;
    int unsigned last[4];
    int unsigned writes;
    d   = pick_die();
    blk = next_block();
    n   = (NUM_TAGS / 2 < 16) ? NUM_TAGS / 2 : 16;  // 8 in boot, 16 in datacenter
    for (int unsigned r = 0; r < 4; r++) last[r] = env.fw.ring_tail[r];
    for (int unsigned i = 0; i < n; i++)
      post_read((d + i) % NUM_DIES, blk, i / NUM_DIES, i % 4, 1, 0);
    round_injected = n;
    writes = 20 + $urandom % 40;
    for (int unsigned w = 0; w < writes; w++) begin
      int unsigned r;
      int unsigned size;
      int unsigned ahead;
      int unsigned v;
      r = $urandom % 4;
      size = env.fw.ring_size(r);
      ahead = (env.fw.ring_tail[r] + size - last[r]) % size;
      v = (last[r] + $urandom % (ahead + 1)) % size;
      env.apb.write(REG_RING_DOORBELL + 12'(16 * r), v);
      last[r] = v;
    end
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    wait_round(round_bound);
    expect_no_cause(ERR_DOORBELL, "doorbell_storm");
  endtask

  task k_sq_full(output int unsigned d);
    int unsigned blk;
    d   = pick_die();
    blk = next_block();
    for (int unsigned i = 0; i < 12; i++) post_read((d + i) % NUM_DIES, blk, i / NUM_DIES, 1, 1);
    round_injected = 12;
  endtask

  task k_cq_full(output int unsigned d);
    int unsigned blk;
    d = pick_die();
    blk = next_block();
    env.fw.reaper_on = 0;
    for (int unsigned i = 0; i < 12; i++)
      post_read((d + i) % NUM_DIES, blk, i / NUM_DIES, i % 4, 1);
    round_injected = 12;
    // Long enough for every read to finish on its die and wait for a completion slot.
    env.wait_cycles(6000 + $urandom % 6000);
    env.fw.reaper_on = 1;
  endtask

  // Corrupted descriptors the reference model predicts (validation codes), between reads.
  task k_desc_corrupt(int unsigned k, output int unsigned d);
    int unsigned blk;
    int unsigned n;
    d   = pick_die();
    blk = next_block();
    n   = 0;
    for (int unsigned i = 0; i < 12; i++) begin
      idn_cmd c;
      int unsigned di;
      di = (d + i) % NUM_DIES;
      if (i % 3 != 1) begin
        post_read(di, blk, i / NUM_DIES, i % 4, 0);
        continue;
      end
      c = env.new_read(di, blk, 0, full_mask(), T_MIN);
      case ((k + i) % 6)
        0: c.opcode = 0;
        1: c.die = NUM_DIES;
        2: c.block = CFG.blocks_per_die;
        3: c.t = T_MAX + 1;
        4: c.mask = 0;
        default: c.opcode = 9;
      endcase
      c.note = "corrupted descriptor";
      post(c, i % 4, 1);
      if (!c.exp_rejected) begin
        round_wrong++;
        idn_dv_log::error(
            $sformatf("faults: desc_corrupt_load: %s: the model does not reject it", c.describe()));
      end
      n++;
    end
    round_injected = n;
  endtask

  // The program's host data range of the AXI model: its scatter segments.
  function void hold_range(idn_cmd c);
    longint unsigned lo;
    longint unsigned hi;
    lo = c.seg_addr[0];
    hi = c.seg_addr[0] + c.seg_len[0];
    for (int unsigned i = 1; i < c.seg_count; i++) begin
      if (c.seg_addr[i] < lo) lo = c.seg_addr[i];
      if (c.seg_addr[i] + c.seg_len[i] > hi) hi = c.seg_addr[i] + c.seg_len[i];
    end
    env.axi.r_hold_lo = lo;
    env.axi.r_hold_hi = hi;
    env.axi.r_hold_seen = 0;
    env.axi.r_hold = 1;
  endfunction

  task wait_held(int unsigned bound);
    int unsigned n;
    n = 0;
    while (env.axi.r_hold_seen == 0 && n < bound) begin
      env.wait_cycles(4);
      n += 4;
    end
  endtask

  task k_abort_program_early(output int unsigned d);
    int unsigned blk;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    background(d);
    c = env.new_program(d, blk, 0, T_MIN);
    hold_range(c);
    c.note = "abort before the die";
    post(c, 0, 1);
    env.model.forget_page(d, idn_ref_model::row_of(blk, 0));
    only_status(c, ST_ABORTED);
    c.check_flash = 0;
    wait_held(20000);
    if (env.axi.r_hold_seen == 0) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: abort_program_early: %s: no read of its host data", c.describe()));
    end
    env.wait_cycles($urandom % 400);
    abort_cmd(c);
    env.cov.sample_event(idn_coverage::EV_ABORT);
    env.wait_cycles(200 + $urandom % 800);
    env.axi.r_hold = 0;
    wait_round(round_bound);
  endtask

  task k_slverr_after_retry(int unsigned k, output int unsigned d);
    int unsigned blk;
    int unsigned t;
    int unsigned s;
    int unsigned feats0;
    int unsigned n;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    t   = (k % 2) ? T_MAX : T_MIN;
    s   = $urandom % PAGE_SECTORS;
    env.preload_page(d, blk, 0, t);
    env.inject_random(d, idn_ref_model::row_of(blk, 0), s, t, t + 1, 1);
    background(d);
    c = env.new_read(d, blk, 0, full_mask(), t, 0, 3);
    feats0 = env.dies[d].feat_log.size();
    post(c, 0, 1);
    only_status(c, ST_AXI_ERROR);
    c.expect_axi_error = 1;
    c.note = "SLVERR after the retry started";
    n = 0;
    while (env.dies[d].feat_log.size() == feats0 && !c.done && n < round_bound) begin
      env.wait_cycles(1);
      n++;
    end
    if (c.done || env.dies[d].feat_log.size() == feats0) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: slverr_after_retry_start: %s: %s before a retry feature write",
                        c.describe(),
                        c.done ? "completed" : "no retry"
                        ));
    end
    for (int unsigned i = 0; i < c.seg_count; i++)
      env.axi.add_error_range(c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], AXI_RESP_SLVERR, 0, 1);
    env.cov.sample_event(idn_coverage::EV_RETRY_FEAT);
    wait_round(round_bound);
    if (c.done && c.cpl.retries < 1) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: slverr_after_retry_start: %s: completion shows %0d retries",
                        c.describe(),
                        c.cpl.retries
                        ));
    end
  endtask

  // The AXI response time-out of the interface contract ("AXI response time-out").
  task k_axi_no_response(output int unsigned d);
    int unsigned blk;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    env.apb.write(REG_TIMEOUT_AXI, AXI_TIMEOUT_CYCLES);
    background(d);
    c = env.new_program(d, blk, 0, T_MIN);
    hold_range(c);
    c.note = "host data never answered";
    post(c, 0, 1);
    env.model.forget_page(d, idn_ref_model::row_of(blk, 0));
    only_status(c, ST_AXI_TIMEOUT);
    c.check_flash = 0;
    wait_held(20000);
    // The transfer is answered (late) only once the command has completed or the round's
    // bound has passed.
    wait_round(round_bound);
    env.axi.r_hold = 0;
    env.apb.write(REG_TIMEOUT_AXI, 32'd1048576);
  endtask

  task k_axi_no_response_write(output int unsigned d);
    int unsigned blk;
    int unsigned k;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    env.apb.write(REG_TIMEOUT_AXI, AXI_TIMEOUT_CYCLES);
    background(d);
    env.preload_page(d, blk, 0, T_MIN);
    c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    c.note = "host writes never answered";
    c.expect_axi_timeout = 1;
    k = env.axi.stall_log.size();
    for (int unsigned i = 0; i < c.seg_count; i++)
      env.axi.add_stall(0, c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], 0, 0);
    post(c, 0, 1);
    only_status(c, ST_AXI_TIMEOUT);
    wait_round(round_bound);
    if (env.axi.stall_log.size() == k) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: axi_no_response_write: %s: no write was withheld", c.describe()));
    end
    // The withheld responses come now; the block takes them as late and frees their IDs.
    env.axi.release_never();
    env.wait_cycles(2000);
    if (env.axi.stalls_open() != 0) begin
      round_wrong++;
      idn_dv_log::error(
          $sformatf(
          "faults: axi_no_response_write: %0d late write responses not taken", env.axi.stalls_open()
          ));
    end
    env.apb.write(REG_TIMEOUT_AXI, 32'd1048576);
  endtask
endclass
