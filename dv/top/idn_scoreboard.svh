// idn_scoreboard: end-to-end checks. Every completion is matched to its posted command by
// ring and descriptor index and checked against the reference model's prediction: tag,
// status, failed and erased masks, corrected counts and retries where determined; every
// byte of a delivered sector is compared in host memory (of a raw sector the pitch of its
// t at the start of its host slot, the rest of the slot is undefined); a program's page is
// compared on the die, every byte of the packed page (pads and the columns past the last
// sector FFh; after ST_BUF_ECC: the page as it was before the program). A completion for
// nothing posted, a second completion, or a command still pending at the end of the test
// is an error. An ST_CTRL_ECC completion of a command whose command-memory word the test
// corrupted (expect_ctrl_ecc) is matched by its tag when its ring and index match nothing
// (they may come from the corrupted word) and counted in n_ctrl_ecc_by_tag. With
// check_plane_fail, the plane_fail field
// of every program and erase completion is checked against the operation the die ran:
// both tags of a two-plane operation report the pair's failed planes (also the tag whose
// own plane passed), a failed one-plane operation bit 0, a passed one-plane operation 0.
// abort_late is checked on every completion: never with ABORTED, never for a command
// whose tag no abort was written for (the abort by tag of the faults and recovery chapter).
// The corrected-bit counts of a read are checked whatever its read status (clean and
// corrected sectors count, on every attempt); the bytes of the sectors delivered under
// UNCORRECTABLE or CRC_ERROR are checked like those of a successful read, and the host
// bytes of failed and erased sectors (never copied) and of a rejected descriptor's buffer
// must still hold the pattern the firmware filled them with, as must those of a read the
// model predicts ABORTED alone (an abort that applied before the die). Every completion is
// checked against the write ordering the host memory recorded: the entry's first write
// address comes after every B response of the writes to its command's host buffer (no
// completion before its data is visible), except for a command the test made an AXI
// response time out for (its write's response comes late or never). With check_no_die_op, a command rejected at
// validation or predicted ABORTED alone must not appear in its die's array log. With
// check_op_count (tests whose rows see one command at a time), every command's array
// operations on its die between posting and completion are counted against the model: a
// read one per attempt (its retries as predicted), a program or erase one, so a replayed
// operation fails. sum_total_corr adds the total corrected count of every completion
// reaped, for the tests that check REG_STAT_CORR against it (idn_test_base).
// Retries from the die: on every read completion, cpl_t.retries is compared with the retry
// steps whose array read the die ran (faults and recovery chapter, "Completion fields"):
// the die's array reads of the command's row from its posting to its completion, each at
// the step of the read-retry feature value in force (the last write of the retry feature
// address before it: retry_default or none is step 0, table entry
// (retry_first + k - 1) mod 16 is step k); a re-issue reads again at its step, so the
// count is the highest step read (none for a die past the configuration's). Where other
// reads of the row share the window, a window whose reads were all at step 0 decides 0 for
// each of them. The check is skipped, and the skip counted by its reason, where the count
// cannot be told from the die: another read of the row in the window with a read at a
// retry step, a value that is not one of the command's steps or names two of them, steps
// out of order, a record lost (ST_CTRL_ECC), or a highest step whose every read met a
// reset of the die before a data out, the next operation or a second status read, other
// than its own reset after one status read (the block may have had no proof that the read
// reached the die). retry_report prints the tally at the end of the test.
class idn_scoreboard;
  // Cycles around a die's reset within which a reset of another die of its channel makes
  // it a channel reset (a channel reset sends FFh to each die in turn).
  localparam longint unsigned RESET_NEAR = 2000;
  idn_host_mem            mem;
  idn_nand_die            dies                            [NUM_DIES];
  idn_coverage            cov;
  idn_cmd                 pending[longint unsigned];
  idn_cmd                 completed                       [       $];
  int unsigned            n_completions;
  int unsigned            n_status[byte unsigned];
  longint unsigned        delivered_bytes;
  longint unsigned        checked_bytes;
  bit                     stop_on_unexpected                          = 0;
  bit                     check_plane_fail                            = 0;
  // Fault tallies: completions for nothing pending, bytes that differ from the model,
  // completions whose status or plane_fail the prediction does not allow.
  int unsigned            n_unexpected;
  longint unsigned        n_bad_bytes;
  int unsigned            n_bad_status;
  int unsigned            n_plane_fail_checked;
  bit                     check_no_die_op                             = 0;
  bit                     check_op_count                              = 0;
  int unsigned            n_op_count_checked;
  int unsigned            n_cpl_order_errors;
  int unsigned            n_cpl_order_checked;
  // ST_CTRL_ECC completions matched by their tag alone.
  int unsigned            n_ctrl_ecc_by_tag;
  // Sum of the total corrected counts of every completion reaped.
  longint unsigned        sum_total_corr;
  // Length of each pending command's die log when it was posted.
  int unsigned            die_mark[longint unsigned];
  // Read-retry settings of the bring-up (the firmware model's REG_RETRY_FEAT,
  // REG_RETRY_DEFAULT and REG_RETRY_TABLE); a feature value the die got that is neither
  // the default nor one of the command's entries skips the retry check of that command.
  byte unsigned           retry_feat_addr                             = 8'h89;
  logic            [31:0] retry_default                               = 32'h0000_0000;
  logic            [31:0] retry_table                     [      16];
  // Retry check tallies: completions checked (with a retry step read among them),
  // skipped by reason, mismatches; read completions that had a retry by the die, the
  // model or the completion, and how many of those were checked.
  int unsigned            n_retry_checked;
  int unsigned            n_retry_checked_stepped;
  int unsigned            n_retry_skipped[string];
  int unsigned            n_retry_bad;
  int unsigned            n_retry_seen;
  int unsigned            n_retry_seen_checked;
  // Reaping cycle of the last read completion of each {die, row}.
  longint unsigned        row_read_done[longint unsigned];

  function new(idn_host_mem mem_i, idn_coverage cov_i);
    mem = mem_i;
    cov = cov_i;
    foreach (retry_table[i]) retry_table[i] = {8'h00, 8'h00, 8'(i + 1), 8'(8'h10 + i)};
  endfunction

  // A ring slot is reused once the block has fetched it, while its command may still be
  // in flight, so the key also holds the tag (unique among commands in flight).
  static function longint unsigned key(int unsigned ring, int unsigned index, int unsigned tag);
    return (longint'(ring) << 32) | (longint'(index) << 8) | tag;
  endfunction

  function void posted(idn_cmd c);
    longint unsigned k;
    k = key(c.ring, c.index, c.tag);
    if (pending.exists(k)) begin
      idn_dv_log::error($sformatf(
                        "sb: ring %0d index %0d posted twice while pending", c.ring, c.index));
    end
    pending[k] = c;
    if (c.die < NUM_DIES && dies[c.die] != null) die_mark[k] = dies[c.die].arr_log.size();
  endfunction

  // The model expects this command to run nothing on its die.
  function bit runs_nothing(idn_cmd c);
    return c.exp_rejected || (c.st_allowed.size() == 1 && c.st_allowed[0] == ST_ABORTED);
  endfunction

  // The die's array log since the command was posted (mark): nothing for a command the
  // model expects to run nothing (check_no_die_op), the model's count of operations
  // otherwise (check_op_count).
  function void check_die_ops(idn_cmd c, int unsigned mark);
    if (c.die >= NUM_DIES) return;
    if (check_no_die_op && runs_nothing(c) && dies[c.die].touched(row_of_cmd(c), mark)) begin
      n_bad_status++;
      idn_dv_log::error($sformatf(
                        "sb: %s: status %h, but the die ran an array operation on it (%s)",
                        c.describe(),
                        c.cpl.status,
                        dies[c.die].block_ops(
                            c.block, mark
                        )
                        ));
    end
    if (check_op_count) check_ops(c, mark);
  endfunction

  // Array operations of the command against the model's count (reads: one per attempt).
  function void check_ops(idn_cmd c, int unsigned mark);
    idn_nand_die::arr_op_e op;
    int unsigned want;
    int unsigned got;
    byte unsigned st;
    st = c.cpl.status;
    if (!c.status_ok(st) || runs_nothing(c)) return;
    case (c.opcode)
      DESC_OP_READ: begin
        if (!c.check_retries) return;
        op   = idn_nand_die::ARR_READ;
        want = c.exp_retries + 1;
      end
      DESC_OP_PROGRAM: begin
        if (st != ST_SUCCESS && st != ST_PROGRAM_FAIL) return;
        op   = idn_nand_die::ARR_PROG;
        want = 1;
      end
      DESC_OP_ERASE: begin
        if (st != ST_SUCCESS && st != ST_ERASE_FAIL) return;
        op   = idn_nand_die::ARR_ERASE;
        want = 1;
      end
      default: return;
    endcase
    got = dies[c.die].count_ops(op, row_of_cmd(c), mark);
    n_op_count_checked++;
    if (got != want) begin
      n_bad_status++;
      idn_dv_log::error($sformatf(
                        "sb: %s: %0d array %s operations on the die, the model expects %0d",
                        c.describe(),
                        got,
                        op.name(),
                        want
                        ));
    end
  endfunction

  static function int unsigned row_of_cmd(idn_cmd c);
    return idn_ref_model::row_of(c.block, c.page);
  endfunction

  // The completion entry's first write address came after every B response of the writes
  // to the command's host buffer.
  function void check_cpl_order(idn_cmd c);
    longint unsigned at;
    bit found;
    at = mem.cpl_issue_cycle(c.ring, c.index, c.tag, found);
    if (!found) begin
      n_cpl_order_errors++;
      idn_dv_log::error(
          $sformatf(
          "sb: %s: completion read by the firmware but never written over AXI", c.describe()));
      return;
    end
    n_cpl_order_checked++;
    for (int unsigned i = 0; i < c.seg_count && i < SG_SEGMENTS; i++) begin
      longint unsigned bad;
      string why;
      if (!mem.writes_done_before(c.seg_addr[i], c.seg_len[i], at, bad, why)) begin
        n_cpl_order_errors++;
        idn_dv_log::error($sformatf(
                          "sb: %s: completion written from host cycle %0d before its data at %h %s",
                          c.describe(),
                          at,
                          bad,
                          {
                            "was visible: ", why
                          }
                          ));
        return;
      end
    end
  endfunction

  // A pending command with this tag whose command-memory word the test corrupted (two
  // bits): its ST_CTRL_ECC completion may carry a ring and index read from that word.
  function bit find_ctrl_ecc(int unsigned tag, output longint unsigned k);
    foreach (pending[j]) begin
      if (pending[j].tag == tag && pending[j].expect_ctrl_ecc) begin
        k = j;
        return 1;
      end
    end
    return 0;
  endfunction

  function idn_cmd completion(cpl_t cpl, longint unsigned cycle);
    longint unsigned k;
    bit by_tag;
    idn_cmd c;
    k = key(cpl.ring, cpl.desc_index, cpl.tag);
    n_completions++;
    sum_total_corr += longint'(cpl.total_corrected);
    by_tag = 0;
    if (!pending.exists(k) && cpl.status == ST_CTRL_ECC) begin
      by_tag = find_ctrl_ecc(cpl.tag, k);
      if (by_tag) n_ctrl_ecc_by_tag++;
    end
    if (!pending.exists(k)) begin
      n_unexpected++;
      idn_dv_log::error($sformatf(
                        "sb: completion for ring %0d index %0d tag %0d status %h: %s",
                        cpl.ring,
                        cpl.desc_index,
                        cpl.tag,
                        cpl.status,
                        "nothing pending there (lost, duplicate or misrouted)"
                        ));
      return null;
    end
    c = pending[k];
    pending.delete(k);
    // A write whose response timed out has no response to order the completion after; a
    // completion matched by its tag alone is not found under the command's ring and index.
    if (!c.expect_axi_timeout && !by_tag) check_cpl_order(c);
    c.done = 1;
    c.cpl = cpl;
    c.completed_cycle = cycle;
    c.completed_at = $realtime;
    if (n_status.exists(cpl.status)) n_status[cpl.status]++;
    else n_status[cpl.status] = 1;
    check(c);
    if (die_mark.exists(k)) begin
      check_die_ops(c, die_mark[k]);
      if (c.opcode == DESC_OP_READ) check_retry_count(c, die_mark[k], by_tag);
      die_mark.delete(k);
    end else if (c.opcode == DESC_OP_READ && 32'(c.cpl.retries) != 0) begin
      // No die model (a die number past the configuration's): no die read anything.
      n_retry_bad++;
      idn_dv_log::error(
          $sformatf(
          "sb: %s: %0d retries in the completion of a read of no die", c.describe(), c.cpl.retries
          ));
    end else if (c.opcode == DESC_OP_READ) begin
      n_retry_checked++;
    end
    if (c.opcode == DESC_OP_READ && c.die < NUM_DIES)
      row_read_done[row_key(c.die, row_of_cmd(c))] = cycle;
    if (cov != null) cov.sample_cpl(c);
    completed.push_back(c);
    return c;
  endfunction

  function string allowed(idn_cmd c);
    string s;
    s = "";
    foreach (c.st_allowed[i]) s = {s, $sformatf("%h ", c.st_allowed[i])};
    return s;
  endfunction

  function void check(idn_cmd c);
    cpl_t p;
    p = c.cpl;
    if (32'(p.tag) != c.tag)
      idn_dv_log::error($sformatf("sb: %s: completion tag %0d", c.describe(), p.tag));
    if (!c.status_ok(p.status)) begin
      n_bad_status++;
      idn_dv_log::error(
          $sformatf("sb: %s: status %h, expected one of %s", c.describe(), p.status, allowed(c)));
      return;
    end
    if (p.abort_late === 1'b1 && (p.status == ST_ABORTED || !c.abort_asked)) begin
      n_bad_status++;
      idn_dv_log::error($sformatf(
                        "sb: %s: abort_late set with status %h, abort %s",
                        c.describe(),
                        p.status,
                        c.abort_asked ? "asked" : "never asked"
                        ));
    end
    if (c.check_masks && (32'(p.failed_mask) != c.exp_failed ||
                          32'(p.erased_mask) != c.exp_erased)) begin
      idn_dv_log::error($sformatf(
                        "sb: %s: failed/erased masks %h/%h, expected %h/%h",
                        c.describe(),
                        p.failed_mask,
                        p.erased_mask,
                        c.exp_failed,
                        c.exp_erased
                        ));
    end
    if (c.check_counts && read_result(
            c
        ) && (32'(p.max_corrected) != c.exp_max_corr ||
              32'(p.total_corrected) != c.exp_total_corr)) begin
      idn_dv_log::error($sformatf(
                        "sb: %s: corrected max/total %0d/%0d, expected %0d/%0d",
                        c.describe(),
                        p.max_corrected,
                        p.total_corrected,
                        c.exp_max_corr,
                        c.exp_total_corr
                        ));
    end
    if (c.check_retries && 32'(p.retries) != c.exp_retries) begin
      idn_dv_log::error(
          $sformatf("sb: %s: %0d retries used, expected %0d", c.describe(), p.retries, c.exp_retries
          ));
    end
    if (check_plane_fail && (c.opcode == DESC_OP_PROGRAM || c.opcode == DESC_OP_ERASE))
      check_planes(c);
    if (read_result(c)) begin
      check_data(c);
      if (c.check_masks) check_untouched(c, c.exp_failed | c.exp_erased, "failed or erased sector");
    end
    if (c.exp_rejected && c.opcode == DESC_OP_READ)
      check_untouched(c, c.mask, "rejected descriptor");
    if (!c.exp_rejected && runs_nothing(c) && c.opcode == DESC_OP_READ)
      check_untouched(c, c.mask, "read aborted before the die");
    if (c.opcode == DESC_OP_PROGRAM && (p.status == ST_SUCCESS || p.status == ST_BUF_ECC) &&
        c.check_flash)
      check_flash(c);
  endfunction

  // A read that completed with the result of its sectors (every sector result is in):
  // delivered sectors are in host memory, and the corrected-bit counts cover every clean
  // and corrected sector, whatever the status says about the others.
  function bit read_result(idn_cmd c);
    byte unsigned st;
    st = c.cpl.status;
    return c.opcode == DESC_OP_READ && (st == ST_SUCCESS || st == ST_ERASED ||
                                        st == ST_UNCORRECTABLE || st == ST_CRC_ERROR);
  endfunction

  // The host bytes of the sectors in sel still hold the fill pattern written before the
  // command was posted: nothing was copied there (erased and failed sectors are not copied;
  // a rejected descriptor moves no data). Checked over the scatter list as filled.
  function void check_untouched(idn_cmd c, int unsigned sel, string what);
    int unsigned k;
    int unsigned bad;
    int unsigned per;
    if (c.fill_value < 0 || sel == 0) return;
    per = c.data_sector_bytes;
    if (c.exp_rejected) per = (c.raw ? SLOT_BYTES : SECTOR_BYTES);
    k   = 0;
    bad = 0;
    for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
      if (!c.mask[s]) continue;
      if (sel[s]) begin
        for (int unsigned i = 0; i < per; i++) begin
          longint unsigned a;
          if (!fill_addr_of(c, k + i, a)) break;
          if (mem.read8(a) != byte'(c.fill_value)) begin
            if (bad == 0)
              idn_dv_log::error($sformatf(
                                "sb: %s: %s %0d: host byte %0d at %h written (%h)",
                                c.describe(),
                                what,
                                s,
                                i,
                                a,
                                mem.read8(
                                    a
                                )
                                ));
            bad++;
          end
        end
      end
      k += per;
    end
    n_bad_bytes += bad;
  endfunction

  // Address of scatter offset off in the scatter list as filled; 0 past its end.
  function bit fill_addr_of(idn_cmd c, int unsigned off, output longint unsigned a);
    int unsigned o;
    o = off;
    a = 0;
    for (int unsigned i = 0; i < c.fill_count; i++) begin
      if (o < c.fill_len[i]) begin
        a = c.fill_addr[i] + o;
        return 1;
      end
      o -= c.fill_len[i];
    end
    return 0;
  endfunction

  function void plane_error(string msg);
    n_bad_status++;
    idn_dv_log::error(msg);
  endfunction

  function void check_planes(idn_cmd c);
    idn_nand_die::op_rec_t r;
    int unsigned own;
    bit found;
    bit [1:0] pf;
    pf = c.cpl.plane_fail;
    own = c.block & 1;
    found = 0;
    if (c.opcode == DESC_OP_PROGRAM && dies[c.die].prog_log.exists(
            (c.block << PAGE_BITS) | c.page
        )) begin
      r = dies[c.die].prog_log[(c.block<<PAGE_BITS)|c.page];
      found = 1;
    end
    if (c.opcode == DESC_OP_ERASE && dies[c.die].erase_log.exists(c.block)) begin
      r = dies[c.die].erase_log[c.block];
      found = 1;
    end
    if (!found) return;  // never reached the array (time-out, abort)
    n_plane_fail_checked++;
    if (r.fail_mask[own]) begin
      bit [1:0] want;
      want = (r.planes > 1) ? r.fail_mask : 2'b01;
      if (pf != want)
        plane_error($sformatf(
                    "sb: %s: plane_fail %b, the die's %0d-plane operation failed %b",
                    c.describe(),
                    pf,
                    r.planes,
                    want
                    ));
    end else if (r.planes > 1) begin
      if (pf != r.fail_mask)
        plane_error($sformatf(
                    "sb: %s: plane_fail %b, own plane %0d passed (planes %b failed)",
                    c.describe(),
                    pf,
                    own,
                    r.fail_mask
                    ));
    end else if (pf != 0) begin
      plane_error($sformatf(
                  "sb: %s: plane_fail %b after a one-plane operation that passed", c.describe(), pf
                  ));
    end
  endfunction

  function void check_data(idn_cmd c);
    int unsigned cmp;
    int unsigned k;
    int unsigned bad;
    int unsigned first_bad;
    k = 0;
    bad = 0;
    first_bad = 0;
    cmp = c.cmp_sector_bytes;
    if (cmp == 0 || cmp > c.data_sector_bytes) cmp = c.data_sector_bytes;
    for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
      if (!c.mask[s]) continue;
      if (c.check_sectors[s]) begin
        for (int unsigned i = 0; i < cmp; i++) begin
          byte unsigned got;
          got = mem.read8(c.sg_addr(k + i));
          if (got != c.exp_data[k+i]) begin
            if (bad == 0) begin
              first_bad = k + i;
              idn_dv_log::error($sformatf(
                                "sb: %s: sector %0d byte %0d at %h is %h, expected %h",
                                c.describe(),
                                s,
                                i,
                                c.sg_addr(
                                    k + i
                                ),
                                got,
                                c.exp_data[k+i]
                                ));
            end
            bad++;
          end
        end
        checked_bytes += cmp;
        delivered_bytes += c.data_sector_bytes;
      end
      k += c.data_sector_bytes;
    end
    if (c.has_meta()) bad += check_meta(c);
    n_bad_bytes += bad;
    if (bad > 1)
      idn_dv_log::error($sformatf(
                        "sb: %s: %0d bytes differ from offset %0d", c.describe(), bad, first_bad));
  endfunction

  // Host metadata of the delivered sectors: the metadata bytes of each sector's granule
  // after the data (the rest of the granule is padding, not checked).
  function int unsigned check_meta(idn_cmd c);
    int unsigned r;
    int unsigned bad;
    r   = 0;
    bad = 0;
    for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
      if (!c.mask[s]) continue;
      if (c.check_sectors[s]) begin
        for (int unsigned i = 0; i < META_BYTES; i++) begin
          byte unsigned got;
          got = mem.read8(c.sg_addr(c.meta_off(r) + i));
          if (got != c.exp_data[c.meta_off(r)+i]) begin
            if (bad == 0)
              idn_dv_log::error($sformatf(
                                "sb: %s: sector %0d metadata byte %0d is %h, expected %h",
                                c.describe(),
                                s,
                                i,
                                got,
                                c.exp_data[c.meta_off(
                                    r
                                )+i]
                                ));
            bad++;
          end
        end
        checked_bytes += META_BYTES;
      end
      r++;
    end
    return bad;
  endfunction

  function void check_flash(idn_cmd c);
    byte unsigned got [];
    int unsigned  row;
    int unsigned  bad;
    row = (c.block << PAGE_BITS) | c.page;
    dies[c.die].peek_page(row, got);
    bad = 0;
    foreach (got[i]) begin
      if (got[i] != c.exp_page[i]) begin
        if (bad == 0) begin
          idn_dv_log::error($sformatf(
                            "sb: %s: flash byte %0d (sector %0d offset %0d) is %h, expected %h",
                            c.describe(),
                            i,
                            i / pitch(
                                c.t
                            ),
                            i % pitch(
                                c.t
                            ),
                            got[i],
                            c.exp_page[i]
                            ));
        end
        bad++;
      end
    end
    n_bad_bytes += bad;
    if (bad > 1) idn_dv_log::error($sformatf("sb: %s: %0d flash bytes differ", c.describe(), bad));
    checked_bytes += PAGE_BYTES;
  endfunction

  function void final_check();
    foreach (pending[k]) begin
      idn_dv_log::error($sformatf("sb: %s: never completed", pending[k].describe()));
    end
    retry_report();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Retries from the die
  // ---------------------------------------------------------------------------------------
  static function longint unsigned row_key(int unsigned die, int unsigned row);
    return (longint'(die) << 32) | row;
  endfunction

  function void retry_skip(idn_cmd c, string why);
    if (n_retry_skipped.exists(why)) n_retry_skipped[why]++;
    else n_retry_skipped[why] = 1;
    if (idn_dv_log::verbose())
      idn_dv_log::note($sformatf("sb: %s: retries not checked: %s", c.describe(), why));
  endfunction

  // Index of the last entry of the die's feature log written at or before cycle at that
  // set the retry feature address; -1 if none.
  function int retry_feat_at(idn_nand_die d, longint unsigned at);
    int lo;
    int hi;
    lo = 0;
    hi = d.feat_log.size();
    while (lo < hi) begin  // first entry written after at
      int mid;
      mid = (lo + hi) / 2;
      if (d.feat_log[mid].at <= at) lo = mid + 1;
      else hi = mid;
    end
    for (int i = lo - 1; i >= 0; i--) if (d.feat_log[i].addr == retry_feat_addr) return i;
    return -1;
  endfunction

  // Whether the block had its proof that the read started at cycle at ran on die di: after
  // it the die took a data out or the next operation before any reset (FFh, FAh), two
  // status reads before the reset (the second poll follows the first one's byte), or one
  // status read and then a reset of this die alone (its own time-out: the busy wait
  // expired; a channel reset resets every die of the channel). A reset first, one status
  // read and then a channel's reset (its byte may have been cut), or nothing leave that
  // open.
  function bit cmd_after_read(int unsigned di, longint unsigned at);
    idn_nand_die d;
    int unsigned polls;
    int lo;
    d = dies[di];
    lo = first_cmd_after(d, at);
    polls = 0;
    for (int i = lo; i < d.cmd_log.size(); i++) begin
      if (d.cmd_log[i].opc inside {8'hFF, 8'hFA})
        return polls >= 2 || (polls == 1 && !chan_reset_near(di, d.cmd_log[i].at));
      if (!(d.cmd_log[i].opc inside {8'h70, 8'h78})) return 1;
      polls++;
    end
    return polls >= 2;
  endfunction

  // Index of the die's first logged command after cycle at.
  function int first_cmd_after(idn_nand_die d, longint unsigned at);
    int lo;
    int hi;
    lo = 0;
    hi = d.cmd_log.size();
    while (lo < hi) begin
      int mid;
      mid = (lo + hi) / 2;
      if (d.cmd_log[mid].at <= at) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // Whether another die of die di's channel took a reset within RESET_NEAR cycles of cycle
  // at (a channel reset, not a reset of die di alone).
  function bit chan_reset_near(int unsigned di, longint unsigned at);
    int unsigned base;
    base = (di / DIES_PER_CH) * DIES_PER_CH;
    for (int unsigned o = base; o < base + DIES_PER_CH; o++) begin
      longint unsigned from;
      if (o == di || dies[o] == null) continue;
      from = (at > RESET_NEAR) ? at - RESET_NEAR : 0;
      for (int i = first_cmd_after(dies[o], from); i < dies[o].cmd_log.size(); i++) begin
        if (dies[o].cmd_log[i].at > at + RESET_NEAR) break;
        if (dies[o].cmd_log[i].opc inside {8'hFF, 8'hFA}) return 1;
      end
    end
    return 0;
  endfunction

  // Retry step of a read at feature value v for command c: 0 for the default, k for the
  // entry of retry k; -1 for a value of no step, -2 for one that names two steps.
  function int retry_step_of(idn_cmd c, logic [31:0] v);
    int step;
    step = (v == retry_default) ? 0 : -1;
    for (int unsigned k = 1; k <= c.retry_max && k <= 15; k++) begin
      if (retry_table[(c.retry_first+k-1)%16] != v) continue;
      if (step != -1) return -2;
      step = int'(k);
    end
    return step;
  endfunction

  // cpl_t.retries against the retry steps the die read for the command (see the header).
  function void check_retry_count(idn_cmd c, int unsigned mark, bit by_tag);
    idn_nand_die d;
    int unsigned row;
    longint unsigned rk;
    int steps[$];
    longint unsigned at[$];
    int top;
    bit proof;
    string ev;
    string shared;
    bit seen;
    d   = dies[c.die];
    row = row_of_cmd(c);
    rk  = row_key(c.die, row);
    // The die's reads of the row in the command's life.
    for (int unsigned i = mark; i < d.arr_log.size(); i++) begin
      bit hit;
      int f;
      int st;
      if (d.arr_log[i].op != int'(idn_nand_die::ARR_READ)) continue;
      hit = 0;
      for (int unsigned k = 0; k < d.arr_log[i].nrows && k < 2; k++)
      if (d.arr_log[i].rows[k] == row) hit = 1;
      if (!hit) continue;
      f  = retry_feat_at(d, d.arr_log[i].at);
      st = (f < 0) ? 0 : retry_step_of(c, d.feat_log[f].value);
      steps.push_back(st);
      at.push_back(d.arr_log[i].at);
      ev = {ev, $sformatf(" R@%0d:%0d", d.arr_log[i].at, st)};
    end
    top = 0;
    foreach (steps[i]) if (steps[i] > top) top = steps[i];
    seen = top > 0 || c.cpl.retries != 0 || (c.check_retries && c.exp_retries != 0);
    if (seen) n_retry_seen++;
    if (by_tag || c.cpl.status == ST_CTRL_ECC) begin
      retry_skip(c, "record lost (ST_CTRL_ECC)");
      return;
    end
    // Another read of the row in the window: its reads cannot be told from this one's, but
    // if every read of the row was at step 0, so were this command's.
    shared = "";
    foreach (pending[j]) begin
      if (pending[j].opcode == DESC_OP_READ && pending[j].die == c.die && row_of_cmd(
              pending[j]
          ) == row)
        shared = "another read of the row in flight";
    end
    if (row_read_done.exists(rk) && row_read_done[rk] > c.posted_cycle)
      shared = "another read of the row in its window";
    if (shared.len() != 0) begin
      foreach (steps[i]) begin
        if (steps[i] != 0) begin
          retry_skip(c, shared);
          return;
        end
      end
    end
    foreach (steps[i]) begin
      if (steps[i] == -1) begin
        retry_skip(c, "feature value of no retry step");
        return;
      end
      if (steps[i] == -2) begin
        retry_skip(c, "feature value of two retry steps");
        return;
      end
      if ((i == 0 && steps[i] != 0) || (i > 0 && steps[i] != steps[i-1] &&
                                        steps[i] != steps[i-1] + 1)) begin
        retry_skip(c, "retry steps out of order");
        return;
      end
    end
    if (top > 0) begin
      proof = 0;
      foreach (steps[i]) if (steps[i] == top && cmd_after_read(c.die, at[i])) proof = 1;
      if (!proof) begin
        retry_skip(c, "last step's read cut by a reset before its proof");
        return;
      end
    end
    n_retry_checked++;
    if (top > 0) n_retry_checked_stepped++;
    if (seen) n_retry_seen_checked++;
    if (32'(c.cpl.retries) != 32'(top)) begin
      n_retry_bad++;
      idn_dv_log::error($sformatf(
                        "sb: %s: status %h, %0d retries in the completion, the die read %0d %s%s",
                        c.describe(),
                        c.cpl.status,
                        c.cpl.retries,
                        top,
                        "retry steps (reads at cycle:step):",
                        ev
                        ));
    end
  endfunction

  // One line per test run, with the read completions that had a retry (by the die's log,
  // the model or the completion) and how many of them were checked. A run whose retried
  // reads were all skipped is not failed for it: every skip reason can arise with a
  // correct block (reads sharing a row, a test's own retry settings, channel resets).
  function void retry_report();
    string s;
    int unsigned m;
    s = "";
    m = 0;
    foreach (n_retry_skipped[r]) begin
      s = {s, (s.len() == 0) ? "" : ", ", $sformatf("%s: %0d", r, n_retry_skipped[r])};
      m += n_retry_skipped[r];
    end
    $display("sb: retries checked %0d (%0d with a retry step), skipped %0d (%s), %0d wrong; %s",
             n_retry_checked, n_retry_checked_stepped, m, s, n_retry_bad,
             $sformatf("%0d retried reads, %0d of them checked", n_retry_seen,
                       n_retry_seen_checked));
  endfunction
endclass
