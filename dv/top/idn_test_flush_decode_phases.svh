// idn_test_flush_decode_phases: a channel flush from a bus fault landing in each phase of a
// decode sector while a neighbour die of the same channel reads. Die A (die 0) stops driving
// after a chosen number of bytes of its full-page read's data-out (the die model's stop knob), so
// the PHY adapter's wait for data bytes times out (timeout_misc) and the channel is flushed and
// reset (interface contract, "Per-die recovery": the channel-wide reset is kept for faults of the
// bus). The stop lands in sector k of A's data-out: in its header (2 bytes in), its body (half
// the codeword), at the codeword's end (the pad not yet), right after the lane word that closes
// its codeword (its whole pitch on the packed page), or two bytes into the next sector. Die B
// (die 1) runs a full-page read of its own at the same time (posted before or after A's), so its
// data phases interleave with A's. Expected (the contract, "Reads re-issued after a channel
// reset", and the reference model): A's read completes TIMEOUT (its wait expired) and is not
// issued again (one array read of its page); every round resets die B (FFh); B's read, if the
// flush cut it, is issued again up to REG_RECOV_CTRL.reissue_max times (reset 2), each counted in
// REG_STAT_REISSUE, and completes SUCCESS with all its data, or CHAN_RESET with exactly
// reissue_max re-issues; B's array reads of its page are at most one more than its re-issues. A
// round counts B's read as cut when REG_STAT_REISSUE advanced or B completed CHAN_RESET. No
// sector of either read reaches host memory with wrong data: each sector's host bytes are the
// reference model's data or, for a read that did not succeed, still the fill pattern; A's sectors
// before sector k, and sector k too where A stopped past the lane word that closes its codeword,
// its whole pitch (after close, next header), must hold their data (they were reported before the
// time-out, and a time-out stop ends a closed sector with its decode job, contract "PEV_DOUT_END"
// and the discard rule). Both dies then serve a one-sector read. Fails when no round had B's read
// cut by the flush, or no round of some phase. The rounds: every phase at every t of t_list, both
// orders, in flush_results; t_min and t_max alone here (flush_results checks each of this test's
// rounds too, with more checks). With check_results (the test flush_results) each round also
// checks the flush results of the interface contract ("Flush results"): neither read completes
// ST_PAIR_ERROR, ERR_CODEC_PAIR stays clear (both are reserved for a pairing mismatch outside a
// flush), and B's read, cut by the flush, completes ST_CHAN_RESET only after reissue_max
// re-issues (the sectors the codec answered during the flush count as not delivered and are read
// again).
class idn_test_flush_decode_phases extends idn_test_base;
  localparam int unsigned DIE_A = 0;
  localparam int unsigned DIE_B = 1;
  localparam int NUM_PHASES = DOUT_PHASES;
  int unsigned blk_next = 400;
  int unsigned cut_b;
  int unsigned cut_b_phase[NUM_PHASES];
  int unsigned reissues_b;
  int unsigned reissue_max;
  int unsigned bad_sectors;
  int unsigned checked_sectors;
  bit check_results;
  int unsigned pair_results;

  static function idn_test_base make(idn_env env_i);
    idn_test_flush_decode_phases t;
    t = new(env_i);
    return t;
  endfunction

  function new(idn_env env_i, string name_i = "flush_decode_phases");
    super.new(env_i, name_i);
  endfunction

  // The flush results of a round (check_results): no ST_PAIR_ERROR, no ERR_CODEC_PAIR.
  task check_flush_results(idn_cmd a, idn_cmd b, string what);
    logic [31:0] v;
    if (a.done && a.cpl.status == ST_PAIR_ERROR) begin
      pair_results++;
      idn_dv_log::error($sformatf(
                        "flush_results: %s: the stopped die's read completed ST_PAIR_ERROR", what));
    end
    if (b.done && b.cpl.status == ST_PAIR_ERROR) begin
      pair_results++;
      idn_dv_log::error(
          $sformatf("flush_results: %s: the read cut by the flush completed ST_PAIR_ERROR", what));
    end
    env.apb.read(REG_ERR_CAUSE, v);
    if (v[ERR_CODEC_PAIR]) begin
      pair_results++;
      idn_dv_log::error($sformatf("flush_results: %s: ERR_CODEC_PAIR set by a flush", what));
      env.apb.write(REG_ERR_CAUSE, 1 << ERR_CODEC_PAIR);
    end
  endtask

  virtual function void setup();
    super.setup();
    env.set_die_times(300, 900, 1500);
    env.fw.timeout_misc = 1000;
    env.max_cycles = 4000000;
  endfunction

  function int unsigned stop_at(int unsigned ph, int unsigned k, int unsigned t);
    return dout_stop_at(ph, k, t);
  endfunction

  // Every sector of c in host memory: the expected data of the page, or untouched (only
  // where want_data is clear and the sector is want_upto or later).
  function void check_sectors(idn_cmd c, string what, bit want_data, int unsigned want_upto = 0);
    idn_cmd e;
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
      int unsigned off;
      bit same;
      bit fill;
      string how;
      off  = s * SECTOR_BYTES;
      same = 1;
      fill = 1;
      for (int unsigned i = 0; i < SECTOR_BYTES; i++) begin
        byte unsigned b;
        b = env.mem.read8(c.sg_addr(off + i));
        if (b != e.exp_data[off+i]) same = 0;
        if (b != byte'(c.fill_value)) fill = 0;
      end
      checked_sectors++;
      if (!same && (want_data || s < want_upto || !fill)) begin
        bad_sectors++;
        how = "neither its data nor the fill";
        if (want_data || s < want_upto) how = "not its data";
        idn_dv_log::error($sformatf(
                          "flush_decode_phases: %s: %s: sector %0d in host memory is %s",
                          what,
                          c.describe(),
                          s,
                          how
                          ));
      end
    end
  endfunction

  virtual task body();
    int unsigned rounds;
    int unsigned tl[$];
    t_list(tl);
    // flush_results runs every round of this test with its flush-result checks on top, so
    // this test runs t_min and t_max alone (every phase, both orders) and leaves the t
    // values between them to flush_results.
    if (!check_results && tl.size() > 2) tl = '{tl[0], tl[$]};
    rounds = 0;
    cut_b = 0;
    reissues_b = 0;
    bad_sectors = 0;
    checked_sectors = 0;
    foreach (cut_b_phase[i]) cut_b_phase[i] = 0;
    begin
      logic [31:0] v;
      env.apb.read(REG_RECOV_CTRL, v);
      reissue_max = v[3:0];
      if (reissue_max != 2)
        idn_dv_log::error(
            $sformatf(
            "flush_decode_phases: REG_RECOV_CTRL.reissue_max reads %0d, reset is 2", reissue_max));
    end
    for (int ph = 0; ph < NUM_PHASES; ph++) begin
      foreach (tl[ti]) begin
        for (int unsigned order = 0; order < 2; order++) begin
          idn_cmd a;
          idn_cmd b;
          int unsigned t;
          int unsigned k;
          int unsigned blk;
          string what;
          logic [31:0] ri0;
          logic [31:0] ri1;
          int unsigned from_a;
          int unsigned from_b;
          int unsigned rst_b0;
          int unsigned reads_a;
          int unsigned reads_b;
          int unsigned ri;
          t   = tl[ti];
          k   = (ti + order) % (PAGE_SECTORS - 1);
          blk = blk_next;
          blk_next += 2;
          what = $sformatf(
              "phase %s t=%0d sector %0d %s",
              DOUT_PHASE_NAME[ph],
              t,
              k,
              order ? "A first" : "B first"
          );
          env.preload_page(DIE_A, blk, 0, t);
          env.preload_page(DIE_B, blk, 0, t);
          a = env.new_read(DIE_A, blk, 0, full_mask(), t);
          b = env.new_read(DIE_B, blk, 0, full_mask(), t);
          env.inject_stop_dout(DIE_A, stop_at(ph, k, t));
          env.apb.read(REG_STAT_REISSUE, ri0);
          from_a = env.dies[DIE_A].arr_log.size();
          from_b = env.dies[DIE_B].arr_log.size();
          rst_b0 = env.dies[DIE_B].n_reset;
          if (order) env.fw.post(a, 0);
          env.fw.post(b, 1);
          if (!order) env.fw.post(a, 0);
          b.st_allowed.push_back(ST_CHAN_RESET);
          b.check_masks   = 0;
          b.check_counts  = 0;
          b.check_retries = 0;
          env.fw.wait_idle(400000, what);
          if (a.done && a.cpl.status != ST_TIMEOUT)
            idn_dv_log::error($sformatf(
                              "flush_decode_phases: %s: stopped die's read completed %h, %s",
                              what,
                              a.cpl.status,
                              "not TIMEOUT"
                              ));
          env.apb.read(REG_STAT_REISSUE, ri1);
          ri = ri1 - ri0;
          reads_a = env.dies[DIE_A].count_ops(idn_nand_die::ARR_READ, idn_ref_model::row_of(blk, 0),
                                              from_a);
          reads_b = env.dies[DIE_B].count_ops(idn_nand_die::ARR_READ, idn_ref_model::row_of(blk, 0),
                                              from_b);
          // The flush landed: the channel reset sent FFh to the neighbour.
          if (env.dies[DIE_B].n_reset == rst_b0)
            idn_dv_log::error(
                $sformatf(
                "flush_decode_phases: %s: no channel reset (no FFh to die %0d)", what, DIE_B));
          if (reads_a != 1)
            idn_dv_log::error(
                $sformatf(
                "flush_decode_phases: %s: %0d array reads of the stopped die's page", what, reads_a
                ));
          if (b.done) begin
            if (b.cpl.status == ST_CHAN_RESET && ri != reissue_max)
              idn_dv_log::error($sformatf(
                                "flush_decode_phases: %s: B CHAN_RESET after %0d re-issues, %s %0d",
                                what,
                                ri,
                                "not",
                                reissue_max
                                ));
            if (b.cpl.status == ST_SUCCESS && ri > reissue_max)
              idn_dv_log::error($sformatf(
                                "flush_decode_phases: %s: B SUCCESS after %0d re-issues, %s %0d",
                                what,
                                ri,
                                "over",
                                reissue_max
                                ));
            if (reads_b > ri + 1)
              idn_dv_log::error($sformatf(
                                "flush_decode_phases: %s: %0d array reads of B's page, %0d %s",
                                what,
                                reads_b,
                                ri,
                                "re-issues"
                                ));
            if (ri != 0 || b.cpl.status == ST_CHAN_RESET) begin
              cut_b++;
              cut_b_phase[ph]++;
            end
            reissues_b += ri;
          end
          // A's sectors before the stop's sector were reported before the time-out, and so
          // was the stop's sector where the die stopped past the lane word that closes its
          // codeword, which on the packed page is its whole pitch (after close, next
          // header; at the codeword's end the closing word still waits for the pad where
          // the pitch is longer than the codeword): the adapter ends that sector at the stop
          // with its decode job (interface contract, "PEV_DOUT_END" and the discard rule:
          // only a flush ends such a sector with a discard). Their jobs complete normally
          // in the flush, so their data reach host memory although A's read times out.
          if (a.done) check_sectors(a, what, 0, (ph >= 3) ? k + 1 : k);
          if (b.done) check_sectors(b, what, b.cpl.status == ST_SUCCESS);
          if (check_results) check_flush_results(a, b, what);
          // Both dies were reset by the channel reset and serve a read (one sector each:
          // the data of every sector was checked on B's read above).
          env.fw.post(env.new_read(DIE_A, blk, 0, 1, t), 2);
          env.fw.post(env.new_read(DIE_B, blk, 0, 1, t), 3);
          env.fw.wait_idle(200000, {what, ": reads after the flush"});
          idn_dv_log::info($sformatf(
                           "flush_decode_phases: %s: A %h, B %h, %0d re-issues, B read %0d times",
                           what,
                           a.cpl.status,
                           b.cpl.status,
                           ri,
                           reads_b
                           ));
          rounds++;
        end
      end
    end
    foreach (cut_b_phase[i]) begin
      idn_dv_log::info($sformatf(
                       "flush_decode_phases: phase %s: %0d rounds with the neighbour's read cut",
                       DOUT_PHASE_NAME[i],
                       cut_b_phase[i]
                       ));
      if (cut_b_phase[i] == 0 && cut_b != 0)
        idn_dv_log::error(
            $sformatf(
            "flush_decode_phases: phase %s: no flush cut the neighbour's read", DOUT_PHASE_NAME[i]
            ));
    end
    idn_dv_log::info($sformatf(
                     "flush_decode_phases: %0d rounds, %0d %s (%0d re-issues), %0d %s, %0d %s",
                     rounds,
                     cut_b,
                     "with the neighbour's read cut",
                     reissues_b,
                     checked_sectors,
                     "sectors checked",
                     bad_sectors,
                     "wrong"
                     ));
    if (cut_b == 0)
      idn_dv_log::error("flush_decode_phases: no flush cut the neighbour's read: case not reached");
    if (check_results)
      idn_dv_log::info(
          $sformatf(
          "flush_results: %0d rounds, %0d pairing results of a flush", rounds, pair_results));
  endtask
endclass
