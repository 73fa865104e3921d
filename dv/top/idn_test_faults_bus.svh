// idn_test_faults_bus: fault kinds of the campaign on the NAND side (the campaign, its
// rounds and its tally are in idn_test_faults). Expected outcomes from the faults and
// recovery chapter and the interface contract ("Per-die recovery"):
//   rb_stuck_low     R/B of the victim's die held low once its array read runs (R/B
//       polling on): at the read's time-out the sequencer reads the status once more, finds
//       the die ready and takes it as an R/B fault: the read completes with the status it
//       reads (the model's: SUCCESS with the page's data), never ST_TIMEOUT; the die's bit
//       of REG_RB_FAULT and ERR_RB_FAULT are set (the interface contract, "R/B
//       cross-check"); the test then releases R/B and clears the bit
//   rb_stuck_high    R/B of the victim's die held high (ready) through the round (R/B
//       polling on): the status read at the first ready sample shows the die busy, an R/B
//       fault: the command is waited on by status polling and completes with the status it
//       reads (the model's: SUCCESS, a read with the page's data, never UNCORRECTABLE), and
//       the die's bit of REG_RB_FAULT and ERR_RB_FAULT are set; the bit is cleared after
//       the round
//   phy_credit_loss  the PHY returns no credit for 1..3 played entries during a read: the
//       adapter's credit wait expires (timeout_misc), the channel is reset (ERR_CHAN_RESET
//       within three time-outs) and its credits resynchronized; the channel's reads
//       complete once, SUCCESS, TIMEOUT or CHAN_RESET; the other channel is untouched
//   timeout_retry_feat  the die stays busy after the retry's set features (tFEAT past
//       timeout_misc): the read completes ST_TIMEOUT, not retried further
//   timeout_two_dies, timeout_two_channels  two dies stuck busy at once, on one channel
//       or one on each of two channels: both operations ST_TIMEOUT, each die reset alone
//   flush_decode_phase  the victim's data-out stops in one of five phases of a sector
//       (header, body, codeword end, the lane word that closes it, the next sector's
//       header, idn_dv_cfg_pkg::dout_stop_at; round k
//       takes phase k mod 5) beside a read of the channel's other die: the victim
//       ST_TIMEOUT, the neighbour SUCCESS or CHAN_RESET; every sector of both in host
//       memory is the model's data or still the fill pattern
// R/B polling is switched on for the R/B kinds only with +FAULT_KIND=rb_stuck_low or
// rb_stuck_high (otherwise the block polls status and the fault has no effect).
class idn_test_faults_bus extends idn_test_faults_load;
  localparam int NUM_PHASES = DOUT_PHASES;
  int unsigned bad_sectors;

  function new(idn_env env_i);
    super.new(env_i);
  endfunction

  virtual function void setup();
    super.setup();
    if (only_kind == "rb_stuck_low" || only_kind == "rb_stuck_high") env.fw.poll_rb = 1;
  endfunction

  virtual function void fault_kinds(ref string kinds[$]);
    super.fault_kinds(kinds);
    kinds.push_back("rb_stuck_low");
    kinds.push_back("rb_stuck_high");
    kinds.push_back("phy_credit_loss");
    kinds.push_back("timeout_retry_feat");
    kinds.push_back("timeout_two_dies");
    kinds.push_back("timeout_two_channels");
    kinds.push_back("flush_decode_phase");
  endfunction

  virtual task run_kind(string kind, int unsigned k, output int unsigned d);
    case (kind)
      "rb_stuck_low": k_rb_low(d);
      "rb_stuck_high": k_rb_high(k, d);
      "phy_credit_loss": k_credit_loss(d);
      "timeout_retry_feat": k_timeout_feat(d);
      "timeout_two_dies", "timeout_two_channels": k_timeout_two(kind, k, d);
      "flush_decode_phase": k_flush_phase(k, d);
      default: super.run_kind(kind, k, d);
    endcase
  endtask

  function int unsigned ch_of(int unsigned di);
    return di / DIES_PER_CH;
  endfunction

  function int unsigned in_ch(int unsigned di);
    return di % DIES_PER_CH;
  endfunction

  // A die taken offline by its failed recovery reset is brought back (REG_DIE_ONLINE).
  task die_online(int unsigned di);
    logic [31:0] v;
    int unsigned n;
    env.apb.read(REG_DIE_OFFLINE, v);
    if (!v[di]) return;
    env.apb.write(REG_DIE_ONLINE, 1 << di);
    n = 0;
    while (v[di] && n < 40000) begin
      env.wait_cycles(200);
      n += 200;
      env.apb.read(REG_DIE_OFFLINE, v);
    end
    if (v[di]) begin
      round_wrong++;
      idn_dv_log::error($sformatf("faults: die %0d still offline after REG_DIE_ONLINE", di));
    end
    env.apb.write(REG_ERR_CAUSE, 1 << ERR_DIE_OFFLINE);
  endtask

  // After an R/B fault round: die di's bit of REG_RB_FAULT set (and no other die's),
  // ERR_RB_FAULT set; both cleared by firmware (write 1 to clear), the bit read back clear.
  task expect_rb_fault(int unsigned di, string kind);
    logic [31:0] v;
    bit seen;
    env.apb.read(REG_RB_FAULT, v);
    if (v != (32'h1 << di)) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: %s: REG_RB_FAULT %h, expected only die %0d's bit", kind, v, di));
    end
    wait_cause(ERR_RB_FAULT, 4000, seen);
    if (!seen) begin
      round_wrong++;
      idn_dv_log::error($sformatf("faults: %s: ERR_RB_FAULT not set", kind));
    end
    env.apb.write(REG_RB_FAULT, v);
    env.apb.read(REG_RB_FAULT, v);
    if (v != 0) begin
      round_wrong++;
      idn_dv_log::error($sformatf("faults: %s: REG_RB_FAULT %h after its write 1 to clear", kind, v
                        ));
    end
  endtask

  task k_rb_low(output int unsigned d);
    int unsigned blk;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    env.apb.write(REG_RB_FAULT, 32'hFFFF_FFFF);
    env.preload_page(d, blk, 0, T_MIN);
    background(d);
    c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    c.note = "R/B stuck low";
    post(c, 0, 1);
    wait_until_die(d, idn_nand_die::ARR_READ, round_bound);
    env.phy[ch_of(d)].rb_force[in_ch(d)] = idn_phy_model::RB_STUCK_LOW;
    wait_round(round_bound);
    env.phy[ch_of(d)].rb_force[in_ch(d)] = idn_phy_model::RB_DIE;
    if (c.done) expect_rb_fault(d, "rb_stuck_low");
    die_online(d);
  endtask

  task k_rb_high(int unsigned k, output int unsigned d);
    int unsigned blk;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    env.apb.write(REG_RB_FAULT, 32'hFFFF_FFFF);
    env.preload_page(d, blk, 0, T_MIN);
    background(d);
    env.phy[ch_of(d)].rb_force[in_ch(d)] = idn_phy_model::RB_STUCK_HIGH;
    if (k % 2 == 0) begin
      c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    end else begin
      c = env.new_program(d, blk, 1, T_MIN);
    end
    c.note = "R/B stuck high";
    post(c, 0, 1);
    wait_round(round_bound);
    env.phy[ch_of(d)].rb_force[in_ch(d)] = idn_phy_model::RB_DIE;
    if (c.done) expect_rb_fault(d, "rb_stuck_high");
    die_online(d);
  endtask

  task k_credit_loss(output int unsigned d);
    int unsigned blk;
    int unsigned ch;
    int unsigned drop0;
    idn_cmd c;
    bit seen;
    d   = pick_die();
    ch  = ch_of(d);
    blk = next_block();
    env.apb.write(REG_ERR_CAUSE, 1 << ERR_CHAN_RESET);
    env.preload_page(d, blk, 0, T_MIN);
    background(d);
    c = env.new_read(d, blk, 0, full_mask(), T_MIN);
    c.note = "PHY credits lost";
    post(c, 0, 1);
    c.st_allowed.push_back(ST_TIMEOUT);
    c.st_allowed.push_back(ST_CHAN_RESET);
    foreach (round_cmds[i]) begin
      if (ch_of(round_cmds[i].die) == ch && round_cmds[i] != c)
        round_cmds[i].st_allowed.push_back(ST_TIMEOUT);
    end
    env.wait_cycles($urandom % 400);
    drop0 = env.phy[ch].n_credits_dropped;
    env.phy[ch].drop_credits = 1 + $urandom % 3;
    wait_round(round_bound);
    wait_cause(ERR_CHAN_RESET, 3 * env.fw.timeout_misc, seen);
    if (env.phy[ch].n_credits_dropped == drop0) begin
      round_wrong++;
      idn_dv_log::error($sformatf("faults: phy_credit_loss: channel %0d dropped no credit", ch));
    end else if (!seen) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: phy_credit_loss: channel %0d lost %0d credits, no channel reset",
                        ch,
                        env.phy[ch].n_credits_dropped - drop0
                        ));
    end
    env.phy[ch].drop_credits = 0;
    env.apb.write(REG_ERR_CAUSE, 1 << ERR_FLUSH);
  endtask

  // tFEAT longer than timeout_misc for the retry's set features, restored at the die's FFh.
  task k_timeout_feat(output int unsigned d);
    int unsigned blk;
    int unsigned s;
    int unsigned feats0;
    int unsigned resets0;
    int unsigned n;
    idn_cmd c;
    d   = pick_die();
    blk = next_block();
    s   = $urandom % PAGE_SECTORS;
    env.preload_page(d, blk, 0, T_MIN);
    env.inject_random(d, idn_ref_model::row_of(blk, 0), s, T_MIN, T_MIN + 1, 1);
    background(d);
    c = env.new_read(d, blk, 0, full_mask(), T_MIN, 0, 3);
    c.note = "time-out in the retry's set features";
    feats0 = env.dies[d].feat_log.size();
    resets0 = env.dies[d].n_reset;
    env.dies[d].t_feat = 4 * env.fw.timeout_misc;
    post(c, 0, 1);
    only_status(c, ST_TIMEOUT);
    n = 0;
    while (env.dies[d].feat_log.size() == feats0 && !c.done && n < round_bound) begin
      env.wait_cycles(1);
      n++;
    end
    if (env.dies[d].feat_log.size() == feats0) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: timeout_retry_feat: %s: %s before a retry feature write",
                        c.describe(),
                        c.done ? "completed" : "no retry"
                        ));
    end
    n = 0;
    while (env.dies[d].n_reset == resets0 && n < round_bound) begin
      env.wait_cycles(1);
      n++;
    end
    env.dies[d].t_feat = env.tm.t_feat;
    wait_round(round_bound);
    die_online(d);
  endtask

  task k_timeout_two(string kind, int unsigned k, output int unsigned d);
    int unsigned blk;
    int unsigned d2;
    idn_cmd cs[2];
    idn_cmd probe;
    d   = pick_die();
    blk = next_block();
    if (kind == "timeout_two_dies")
      d2 = ch_of(d) * DIES_PER_CH + (in_ch(d) + 1 + $urandom % (DIES_PER_CH - 1)) % DIES_PER_CH;
    else d2 = (d + DIES_PER_CH * (1 + $urandom % (NUM_CH - 1))) % NUM_DIES;
    foreach (cs[i]) begin
      int unsigned di;
      di = (i == 0) ? d : d2;
      env.preload_page(di, blk, 0, T_MIN);
      env.inject_stuck(di);
      case ((k + i) % 3)
        0: cs[i] = env.new_read(di, blk, 0, full_mask(), T_MIN);
        1: begin
          cs[i] = env.new_program(di, blk, 1, T_MIN);
          env.model.forget_page(di, idn_ref_model::row_of(blk, 1));
        end
        default: cs[i] = env.new_erase(di, blk + 2);
      endcase
    end
    foreach (cs[i]) begin
      post(cs[i], i, 1, 0);
      only_status(cs[i], ST_TIMEOUT);
    end
    env.fw.ring_owed_doorbells();
    wait_round(round_bound);
    // The second die serves a read too (finish_round checks the first).
    if (round_done()) begin
      env.preload_page(d2, blk + 1, 0, T_MIN);
      probe = env.new_read(d2, blk + 1, 0, full_mask(), T_MIN);
      post(probe, 2);
      wait_round(round_bound);
    end
    round_injected = 2;
  endtask

  function int unsigned stop_at(int unsigned ph, int unsigned s, int unsigned t);
    return dout_stop_at(ph, s, t);
  endfunction

  // Every sector of c in host memory: the model's data of the page, or the fill pattern.
  function void check_sectors(idn_cmd c);
    idn_cmd e;
    if (c.fill_value < 0) return;
    e = new();
    e.opcode = DESC_OP_READ;
    e.die = c.die;
    e.block = c.block;
    e.page = c.page;
    e.mask = c.mask;
    e.t = c.t;
    e.seg_count = c.seg_count;
    e.seg_addr = c.seg_addr;
    e.seg_len = c.seg_len;
    env.model.predict_read(e);
    for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
      bit same;
      bit fill;
      same = 1;
      fill = 1;
      for (int unsigned i = 0; i < SECTOR_BYTES; i++) begin
        byte unsigned b;
        b = env.mem.read8(c.sg_addr(s * SECTOR_BYTES + i));
        if (b != e.exp_data[s*SECTOR_BYTES+i]) same = 0;
        if (b != byte'(c.fill_value)) fill = 0;
      end
      if (!same && !fill) begin
        round_wrong++;
        idn_dv_log::error($sformatf(
                          "faults: flush_decode_phase: %s: sector %0d is %s",
                          c.describe(),
                          s,
                          "neither its data nor the fill pattern"
                          ));
      end
    end
  endfunction

  task k_flush_phase(int unsigned k, output int unsigned d);
    int unsigned blk;
    int unsigned s;
    int unsigned nb;
    idn_cmd a;
    idn_cmd b;
    d   = pick_die();
    blk = next_block();
    nb  = ch_of(d) * DIES_PER_CH + (in_ch(d) + 1) % DIES_PER_CH;
    // Sectors 0 to page_sectors - 2, as in the test flush_decode_phases: a stop in the last
    // sector's phases may come after the bytes the block reads of the page.
    s   = $urandom % (PAGE_SECTORS - 1);
    env.preload_page(d, blk, 0, T_MIN);
    env.preload_page(nb, blk, 0, T_MIN);
    env.inject_stop_dout(d, stop_at(k % NUM_PHASES, s, T_MIN));
    a = env.new_read(d, blk, 0, full_mask(), T_MIN);
    b = env.new_read(nb, blk, 0, full_mask(), T_MIN);
    a.note = "data out stopped";
    if (k % 2 == 0) begin
      post(a, 0, 1);
      post(b, 1);
    end else begin
      post(b, 1);
      post(a, 0, 1);
    end
    only_status(a, ST_TIMEOUT);
    b.st_allowed.push_back(ST_CHAN_RESET);
    wait_round(round_bound);
    if (env.dies[d].stop_dout_after >= 0) begin
      round_wrong++;
      idn_dv_log::error($sformatf(
                        "faults: flush_decode_phase: %s: the stop never came", a.describe()));
      env.dies[d].stop_dout_after = -1;
    end
    if (a.done) check_sectors(a);
    if (b.done && b.cpl.status != ST_SUCCESS) check_sectors(b);
  endtask
endclass
