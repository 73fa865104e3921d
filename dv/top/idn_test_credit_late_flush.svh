// idn_test_credit_late_flush: transmit credits that come back late, inside the flush of the
// channel reset they caused (interface contract, "PHY interface protocol", "Cache
// operations, flush, buffer ECC and host metadata", "Flush agreed with the codec"; the
// faults and recovery chapter, "Channel reset", "What a flushed operation becomes").
// timeout_misc is drawn per seed from 800 to 1,500 cycles. Each round (one die of channel 0,
// then one of the last channel) posts two programs to pages 0 and 1 of one block of the
// die; while the die takes the first program's data-in (a random column from an eighth to
// half of the page) the channel's PHY model stalls its transmit FIFO from cycle t0 to
// t0 + timeout_misc + D (D: +CREDIT_LATE_D, default 400): nothing played, no credit
// returned, then the held entries play one per cycle, each with its credit. Expected: one
// PEV_TIMEOUT on the channel and one channel reset (ERR_CHAN_RESET, the channel's bit of
// REG_ERR_CHAN, one flush); the flush ends with every credit back (the PHY model holds no
// slot when flush_done_o rises), with no expired wait (no flush_timeout_o, ERR_FLUSH
// clear); no push into a full PHY FIFO (the PHY model's check) and no credit count above
// phy_tx_credits (the PHY checker's entries_within_credits, the adapter's own assertions);
// FFh to every die of the channel, none offline; the first program ends ST_TIMEOUT (its
// bus wait expired; reference model: exp_bus_timeout) and the second ST_CHAN_RESET if the
// sequencer held it when the reset came, else SUCCESS with its page on flash as the
// reference model predicts (dispatched after the reset). Then a program and a read of a
// fresh block on each die of the channel pass, data compared by the scoreboard.
// Every round also checks the stop of the time-out (the PHY adapter chapter, "Bounded waits"
// and "Flush"): no entry reaches the PHY from the cycle after the PEV_TIMEOUT through the
// end of its flush (the flush probe's count; its assertion checks the same in every test).
// The subclass credit_lost_flush loses those credits instead (hold_lose): the flush's
// credit wait expires and resynchronizes the count (flush_timeout_o, ERR_FLUSH), and the
// channel recovers the same way. The subclass credit_at_timeout ends the stall in the cycle
// after the PEV_TIMEOUT (hold_to_timeout), so the held entries play and their credits come
// back while the adapter is stopped by the time-out but not yet flushing, the case in which
// only the stop keeps the data-in's next entries off the bus.
class idn_test_credit_late_flush extends idn_test_recov_base;
  localparam int unsigned TMISC_MIN = 800;
  localparam int unsigned TMISC_MAX = 1500;
  bit lose;  // credits lost in the window (credit_lost_flush), else returned late
  bit to_timeout;  // the stall ends at the PEV_TIMEOUT (credit_at_timeout)
  int unsigned late_d = 400;
  int unsigned tmisc;
  int unsigned blk_next = 40;
  int unsigned n_rounds;
  int unsigned n_p2_cut;  // rounds whose second program the channel reset cut

  static function idn_test_base make(idn_env env_i);
    idn_test_credit_late_flush t;
    t = new(env_i, "credit_late_flush");
    return t;
  endfunction

  function new(idn_env env_i, string name_i);
    super.new(env_i, name_i);
  endfunction

  virtual function void setup();
    super.setup();
    tmisc = TMISC_MIN + $urandom % (TMISC_MAX - TMISC_MIN + 1);
    void'($value$plusargs("CREDIT_LATE_D=%d", late_d));
    env.fw.timeout_misc = tmisc;
    env.set_die_times(300, 900, 1500);
    env.max_cycles = 2000000;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  // Waits until die d takes the data-in of row at column col or later; 0 if it never does.
  task wait_data_in(int unsigned d, int unsigned row, int unsigned col, output bit seen);
    int unsigned n;
    n = 0;
    seen = 0;
    while (n < 400000) begin
      idn_nand_die die;
      die = env.dies[d];
      if (die.cur_cmd == 8'h80 && die.addr_taken && die.prog_open[die.prog_plane] &&
          die.prog_row[die.prog_plane] == row && die.col >= col) begin
        seen = 1;
        return;
      end
      env.wait_cycles(1);
      n++;
    end
  endtask

  // Program and read back page 0 of a fresh block on die d (statuses and data from the
  // reference model, compared by the scoreboard).
  task program_read(int unsigned d, string what);
    int unsigned blk;
    blk = next_block();
    env.fw.post(env.new_program(d, blk, 0, T_MIN), 0);
    env.fw.wait_idle(200000, {what, ": program after the channel reset"});
    env.fw.post(env.new_read(d, blk, 0, full_mask(), T_MIN), 1);
    env.fw.wait_idle(200000, {what, ": read after the channel reset"});
  endtask

  task round(int unsigned ch, int unsigned k);
    idn_phy_model phy;
    idn_cmd p1;
    idn_cmd p2;
    int unsigned d;
    int unsigned blk;
    int unsigned col;
    int unsigned pev0;
    int unsigned starts0;
    int unsigned ends0;
    int unsigned expired0;
    int unsigned over0;
    int unsigned stopped0;
    int unsigned n_end;
    longint unsigned t0;
    longint unsigned t1;
    logic [31:0] v;
    bit seen;
    string what;
    phy = env.phy[ch];
    d   = ch * DIES_PER_CH + $urandom % DIES_PER_CH;
    blk = next_block();
    col = PAGE_BYTES / 8 + $urandom % (PAGE_BYTES / 2 - PAGE_BYTES / 8);
    col -= col % BEATS;
    what = $sformatf("round %0d (channel %0d die %0d, column %0d)", k, ch, d, col);
    clear_causes();
    env.apb.write(REG_ERR_CHAN, 32'hFF);
    if (!idn_dv_cfg_pkg::flush_probe_seen[ch])
      idn_dv_log::error($sformatf("%s: %s: the flush probe is not live", name, what));
    pev0 = idn_dv_cfg_pkg::flush_pev_timeouts[ch];
    starts0 = idn_dv_cfg_pkg::flush_starts[ch];
    ends0 = idn_dv_cfg_pkg::flush_ends[ch];
    expired0 = idn_dv_cfg_pkg::flush_expired[ch];
    over0 = phy.n_tx_overflows;
    stopped0 = idn_dv_cfg_pkg::flush_stopped_entries[ch];

    p1 = env.new_program(d, blk, 0, T_MIN);
    p1.exp_bus_timeout = 1;
    p1.note = "data-in under stopped credits";
    p2 = env.new_program(d, blk, 1, T_MIN);
    p2.note = "program behind the stopped data-in";
    env.fw.post(p1, 0, 0);
    env.fw.post(p2, 0, 1);
    // The second program ends NST_FLUSHED (ST_CHAN_RESET) if the sequencer holds it when the
    // channel reset comes; if it is still queued before the sequencer it is dispatched after
    // the reset and completes as predicted (the faults and recovery chapter, "What a
    // flushed operation becomes"): which one is the design's timing.
    p2.st_allowed.push_back(ST_CHAN_RESET);
    wait_data_in(d, idn_ref_model::row_of(blk, 0), col, seen);
    if (!seen) begin
      idn_dv_log::error(
          $sformatf("%s: %s: the first program's data-in never reached the column", name, what));
      env.fw.wait_idle(400000, what);
      return;
    end
    t0 = phy.cycle + 1;
    t1 = lose ? t0 + tmisc : t0 + tmisc + late_d;
    if (to_timeout) phy.hold_to_timeout(t0);
    else phy.hold_tx(t0, t1, lose);
    env.fw.wait_idle(400000, {what, ": the two programs"});
    phy.hold_off();
    if (to_timeout) t1 = phy.hold_end_at;
    if (p2.done && p2.cpl.status == ST_CHAN_RESET) begin
      env.model.forget_page(d, idn_ref_model::row_of(blk, 1));
      n_p2_cut++;
    end

    // The fault happened as arranged: a stall that held entries past timeout_misc, or
    // credits lost.
    if (!lose && (!phy.hold_ended || phy.hold_owed_at_end == 0 ||
                  phy.n_hold_cycles < longint'(tmisc)))
      idn_dv_log::error($sformatf(
                        "%s: %s: the stall %s (%0d entries held at its end, %0d cycles held)",
                        name,
                        what,
                        phy.hold_ended ? "held no entry long enough" : "never ended",
                        phy.hold_owed_at_end,
                        phy.n_hold_cycles
                        ));
    if (lose && phy.n_hold_lost == 0)
      idn_dv_log::error($sformatf("%s: %s: no credit was lost", name, what));
    if (phy.n_tx_overflows != over0)
      idn_dv_log::error(
          $sformatf(
          "%s: %s: %0d pushes into a full PHY transmit FIFO", name, what, phy.n_tx_overflows - over0
          ));

    // The stall ended as arranged: in the cycle after the PEV_TIMEOUT, before the flush
    // started, with entries owed.
    if (to_timeout && !(phy.hold_ended && phy.hold_owed_at_end != 0 &&
                        phy.hold_end_at > idn_dv_cfg_pkg::flush_pev_at[ch] &&
                        phy.hold_end_at < idn_dv_cfg_pkg::flush_start_at[ch]))
      idn_dv_log::error($sformatf(
                        "%s: %s: case not reached: stall ended at cycle %0d with %0d %s %0d, %s %0d",
                        name,
                        what,
                        phy.hold_end_at,
                        phy.hold_owed_at_end,
                        "entries held, PEV_TIMEOUT at",
                        idn_dv_cfg_pkg::flush_pev_at[ch],
                        "flush start at",
                        idn_dv_cfg_pkg::flush_start_at[ch]
                        ));

    // The time-out stops the adapter until its flush: no entry from the cycle after the
    // PEV_TIMEOUT through the flush's end.
    if (idn_dv_cfg_pkg::flush_stopped_entries[ch] != stopped0)
      idn_dv_log::error($sformatf(
                        "%s: %s: %0d entries sent to the PHY between the PEV_TIMEOUT and %s",
                        name,
                        what,
                        idn_dv_cfg_pkg::flush_stopped_entries[ch] - stopped0,
                        "the flush's end"
                        ));

    // One time-out event, one channel reset, one flush.
    if (idn_dv_cfg_pkg::flush_pev_timeouts[ch] - pev0 != 1)
      idn_dv_log::error($sformatf(
                        "%s: %s: %0d PEV_TIMEOUT events on the channel, expected 1",
                        name,
                        what,
                        idn_dv_cfg_pkg::flush_pev_timeouts[ch] - pev0
                        ));
    if (idn_dv_cfg_pkg::flush_starts[ch] - starts0 != 1 ||
        idn_dv_cfg_pkg::flush_ends[ch] - ends0 != 1)
      idn_dv_log::error($sformatf(
                        "%s: %s: %0d flushes started and %0d ended, expected one",
                        name,
                        what,
                        idn_dv_cfg_pkg::flush_starts[ch] - starts0,
                        idn_dv_cfg_pkg::flush_ends[ch] - ends0
                        ));
    wait_cause(ERR_CHAN_RESET, 4000, seen);
    if (!seen) idn_dv_log::error($sformatf("%s: %s: ERR_CHAN_RESET not set", name, what));
    env.apb.read(REG_ERR_CHAN, v);
    if (v[NUM_CH-1:0] != (NUM_CH'(1) << ch))
      idn_dv_log::error($sformatf(
                        "%s: %s: REG_ERR_CHAN %h, expected only channel %0d", name, what, v, ch));
    env.apb.write(REG_ERR_CHAN, v);

    // The flush's end: every credit back (late) or resynchronized after its wait expired
    // (lost); either way the PHY holds no slot when flush_done_o rises.
    n_end = 0;
    foreach (idn_dv_cfg_pkg::flush_end_log[i]) begin
      idn_dv_cfg_pkg::flush_end_rec_t r;
      r = idn_dv_cfg_pkg::flush_end_log[i];
      if (r.ch != ch || r.at < t0) continue;
      n_end++;
      if (r.held != 0)
        idn_dv_log::error($sformatf(
                          "%s: %s: the flush ended at cycle %0d with %0d PHY FIFO slots held %s",
                          name,
                          what,
                          r.at,
                          r.held,
                          "(credits still owed)"
                          ));
    end
    if (n_end != 1)
      idn_dv_log::error($sformatf("%s: %s: %0d flush ends logged, expected 1", name, what, n_end));
    env.apb.read(REG_ERR_CAUSE, v);
    if (!lose) begin
      if (idn_dv_cfg_pkg::flush_expired[ch] != expired0)
        idn_dv_log::error($sformatf(
                          "%s: %s: a wait of the flush expired (flush_timeout_o), %s",
                          name,
                          what,
                          "though every credit came within it"
                          ));
      if (v[ERR_FLUSH])
        idn_dv_log::error(
            $sformatf("%s: %s: ERR_FLUSH set, though every credit came within the wait", name, what
            ));
      if (n_end == 1 && phy.hold_owed_at_end != 0 && idn_dv_cfg_pkg::flush_expired[ch] == expired0)
        env.cov.sample_event(idn_coverage::EV_CREDIT_BACK_FLUSH);
    end else begin
      if (idn_dv_cfg_pkg::flush_expired[ch] - expired0 != 1)
        idn_dv_log::error($sformatf(
                          "%s: %s: %0d expired flush waits, expected 1 (credits lost)",
                          name,
                          what,
                          idn_dv_cfg_pkg::flush_expired[ch] - expired0
                          ));
      if (!v[ERR_FLUSH])
        idn_dv_log::error($sformatf("%s: %s: ERR_FLUSH not set, credits lost", name, what));
      if (idn_dv_cfg_pkg::flush_expired[ch] - expired0 == 1 && v[ERR_FLUSH])
        env.cov.sample_event(idn_coverage::EV_CREDIT_RESYNC_FLUSH);
    end

    // The channel reset completed: FFh to every die of the channel, none offline.
    for (int unsigned i = 0; i < DIES_PER_CH; i++) begin
      int unsigned di;
      di = ch * DIES_PER_CH + i;
      if (cmds_since(di, 8'hFF, t0) == 0)
        idn_dv_log::error($sformatf("%s: %s: die %0d got no FFh", name, what, di));
    end
    env.apb.read(REG_DIE_OFFLINE, v);
    if (v != 0) idn_dv_log::error($sformatf("%s: %s: REG_DIE_OFFLINE %h", name, what, v));
    clear_causes();

    // Later traffic on the channel.
    for (int unsigned i = 0; i < DIES_PER_CH; i++) program_read(ch * DIES_PER_CH + i, what);
    idn_dv_log::info($sformatf(
                     "%s: %s: timeout_misc %0d, window %0d..%0d, %0d entries held at its end, %s",
                     name,
                     what,
                     tmisc,
                     t0,
                     t1,
                     phy.hold_owed_at_end,
                     $sformatf(
                         "%0d credits lost, PEV_TIMEOUT at %0d, flush from %0d, programs %h %h",
                         phy.n_hold_lost,
                         idn_dv_cfg_pkg::flush_pev_at[ch],
                         idn_dv_cfg_pkg::flush_start_at[ch],
                         p1.cpl.status,
                         p2.cpl.status
                     )
                     ));
    n_rounds++;
  endtask

  virtual task body();
    if (!lose && !to_timeout && late_d + 2 * CFG.phy_tx_credits + 100 >= tmisc)
      idn_dv_log::error(
          $sformatf(
          "%s: D = %0d does not fall inside the flush's wait of %0d cycles", name, late_d, tmisc));
    round(0, 0);
    if (NUM_CH > 1) round(NUM_CH - 1, 1);
    idn_dv_log::info($sformatf(
                     "%s: %0d rounds, %0d with the second program cut, timeout_misc %0d",
                     name,
                     n_rounds,
                     n_p2_cut,
                     tmisc
                     ));
  endtask
endclass
