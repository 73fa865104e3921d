// xor_ref_model: the transaction-level model of idn_xor, written from its specification
// (the XOR parity chapter): per stripe its data dies, bound frames, pages ended, broken
// flag, close (parity die and count) and accumulator (per sector, XOR words 0 .. XW - 1
// masked past the metadata, and the address record); per rebuild context its output frame,
// mask, member count, the members absorbed per sector (each at most once), the failed
// sectors, the first failed member and the buffer-ECC cause. The environment calls it at
// the edge of every command handshake, tap and encode tap; it returns the response each
// command causes (cause, and when the response is due) and the words a read-out must write.
class xor_ref_model;
  typedef struct {
    bit          open;
    bit          closing;
    bit          broken;
    bit          dies[int unsigned];         // data dies added (bound or ended)
    int unsigned frame_bound[int unsigned];  // frame -> die, while bound
    int unsigned added;
    int unsigned ended;
    int unsigned close_die;
    int unsigned close_count;
    int unsigned close_tag;
    bit          ready_sent;                 // XRSP_READY answered for the close
    word_t       acc[PAGE_SECTORS][XW];
    meta_t       rec[PAGE_SECTORS];
  } stripe_t;

  typedef struct {
    bit busy;
    int unsigned frame;
    int unsigned mask;
    int unsigned count;
    int unsigned tag;
    int unsigned absorbed[PAGE_SECTORS];
    bit member_seen[longint unsigned];  // {die, sector}
    int unsigned failed;  // sectors a member will not deliver or that had a buffer ECC error
    int unsigned rebuilt;
    bit have_fail_die;
    int unsigned fail_die;
    bit buf_ecc;
    word_t acc[PAGE_SECTORS][XW];
  } rebuild_t;

  stripe_t st[NUM_STRIPES];
  rebuild_t rb[NUM_REBUILDS];
  // Counters of the unit's pulses, as the model expects them.
  int unsigned n_parity;
  int unsigned n_rebuilt;
  int unsigned n_err;

  function new();
    reset();
  endfunction

  function void clear_stripe(int unsigned s);
    st[s].open = 0;
    st[s].closing = 0;
    st[s].broken = 0;
    st[s].dies.delete();
    st[s].frame_bound.delete();
    st[s].added = 0;
    st[s].ended = 0;
    st[s].ready_sent = 0;
    for (int unsigned k = 0; k < n_sectors; k++) begin
      st[s].rec[k] = '0;
      for (int unsigned w = 0; w < n_xw; w++) st[s].acc[k][w] = '0;
    end
  endfunction

  function void clear_rebuild(int unsigned r);
    rb[r].busy = 0;
    rb[r].member_seen.delete();
    rb[r].failed = 0;
    rb[r].rebuilt = 0;
    rb[r].have_fail_die = 0;
    rb[r].buf_ecc = 0;
    for (int unsigned k = 0; k < n_sectors; k++) begin
      rb[r].absorbed[k] = 0;
      for (int unsigned w = 0; w < n_xw; w++) rb[r].acc[k][w] = '0;
    end
  endfunction

  function void reset();
    for (int unsigned s = 0; s < NUM_STRIPES; s++) clear_stripe(s);
    for (int unsigned r = 0; r < NUM_REBUILDS; r++) clear_rebuild(r);
  endfunction

  // The stripe a frame is bound to, -1 when none.
  function int stripe_of_frame(int unsigned frame);
    for (int unsigned s = 0; s < NUM_STRIPES; s++) if (st[s].frame_bound.exists(frame)) return s;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Accumulate paths.
  // ---------------------------------------------------------------------------------------
  function void tap(buf_req_t t);
    int s;
    int unsigned sec;
    s   = stripe_of_frame(32'(t.slot) / PAGE_SECTORS);
    sec = 32'(t.slot) % PAGE_SECTORS;
    if (s < 0 || !t.we || 32'(t.word) >= XW) return;
    st[s].acc[sec][t.word] ^= t.wdata & word_mask(32'(t.word));
  endfunction

  function void enc(codec_job_t j);
    int s;
    s = stripe_of_frame(32'(j.slot) / PAGE_SECTORS);
    if (s < 0 || j.mode != CODEC_ENC || j.meta_in_slot) return;
    st[s].rec[32'(j.slot)%PAGE_SECTORS] ^= j.meta;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stripe commands. Each returns the cause of the response it causes at once (XRSP_ADD),
  // or sets what a later response will carry.
  // ---------------------------------------------------------------------------------------
  function xor_cause_e add(int unsigned s, int unsigned die, int unsigned frame);
    int unsigned limit;
    limit = NUM_DIES - 1;
    if (st[s].closing && st[s].close_count < limit) limit = st[s].close_count;
    if (st[s].dies.exists(die)) begin
      n_err++;
      return XE_DUP_DIE;
    end
    if (st[s].added + 1 > limit) begin
      n_err++;
      return XE_COUNT;
    end
    st[s].open = 1;
    st[s].dies[die] = 1;
    st[s].frame_bound[frame] = die;
    st[s].added++;
    return XE_NONE;
  endfunction

  function void add_end(int unsigned s, int unsigned frame, bit keep);
    if (!st[s].frame_bound.exists(frame)) begin
      xor_log::error($sformatf("model: ADD_END of stripe %0d frame %0d not bound", s, frame));
      return;
    end
    st[s].frame_bound.delete(frame);
    st[s].ended++;
    if (!keep) st[s].broken = 1;
  endfunction

  // A close: accepted; its XRSP_READY comes when ready_due() says so.
  function void close(int unsigned s, int unsigned die, int unsigned count, int unsigned tag);
    st[s].open = 1;
    st[s].closing = 1;
    st[s].close_die = die;
    st[s].close_count = count;
    st[s].close_tag = tag;
    st[s].ready_sent = 0;
  endfunction

  // The close's response is due: every counted page has ended (or more were added than
  // counted, or the stripe is broken, once every bound page has ended).
  function bit ready_due(int unsigned s);
    if (!st[s].closing || st[s].ready_sent) return 0;
    if (st[s].frame_bound.size() != 0) return 0;
    return st[s].ended >= st[s].close_count || st[s].broken || st[s].added > st[s].close_count ||
        st[s].dies.exists(
        st[s].close_die
    );
  endfunction

  // The cause of XRSP_READY; a cause other than XE_NONE clears and frees the stripe.
  function xor_cause_e ready(int unsigned s);
    xor_cause_e c;
    c = XE_NONE;
    if (st[s].broken) c = XE_BROKEN;
    else if (st[s].dies.exists(st[s].close_die)) c = XE_DUP_DIE;
    else if (st[s].added > st[s].close_count) c = XE_COUNT;
    st[s].ready_sent = 1;
    if (c != XE_NONE) begin
      n_err++;
      clear_stripe(s);
    end
    return c;
  endfunction

  // The words of a parity read-out of stripe s: accumulator, the record at sector_bytes,
  // zero past the metadata. Clears and frees the stripe.
  function void parity(int unsigned s, ref word_t img[PAGE_SECTORS][XW]);
    for (int unsigned k = 0; k < n_sectors; k++) begin
      for (int unsigned w = 0; w < n_xw; w++) begin
        img[k][w] = (st[s].acc[k][w] ^ meta_word(st[s].rec[k], w)) & word_mask(w);
      end
    end
    n_parity++;
    clear_stripe(s);
  endfunction

  function void drop(int unsigned s);
    clear_stripe(s);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Rebuild commands.
  // ---------------------------------------------------------------------------------------
  function void rb_start(int unsigned r, int unsigned frame, int unsigned mask, int unsigned count,
                         int unsigned tag);
    clear_rebuild(r);
    rb[r].busy  = 1;
    rb[r].frame = frame;
    rb[r].mask  = mask;
    rb[r].count = count;
    rb[r].tag   = tag;
  endfunction

  function void note_fail(int unsigned r, int unsigned die);
    if (!rb[r].have_fail_die) begin
      rb[r].have_fail_die = 1;
      rb[r].fail_die = die;
    end
  endfunction

  // A member sector absorbed (words as the buffer returned them, ecc: any word with a
  // double-bit error). Returns 1 when the sector is complete and is to be written out,
  // with its words in img.
  function bit rb_member(int unsigned r, int unsigned die, int unsigned sector,
                         const ref word_t words[XW], input bit ecc, ref word_t img[XW]);
    longint unsigned k;
    k = (longint'(die) << 8) | longint'(sector);
    if (rb[r].member_seen.exists(k))
      xor_log::error($sformatf("model: member die %0d sector %0d absorbed twice", die, sector));
    rb[r].member_seen[k] = 1;
    rb[r].absorbed[sector]++;
    if (ecc) begin
      rb[r].buf_ecc = 1;
      rb[r].failed[sector] = 1;
      note_fail(r, die);
    end
    for (int unsigned w = 0; w < n_xw; w++) rb[r].acc[sector][w] ^= words[w] & word_mask(w);
    if (rb[r].absorbed[sector] == rb[r].count && !rb[r].failed[sector] && rb[r].mask[sector]) begin
      for (int unsigned w = 0; w < n_xw; w++) img[w] = rb[r].acc[sector][w];
      rb[r].rebuilt[sector] = 1;
      n_rebuilt++;
      return 1;
    end
    return 0;
  endfunction

  function void rb_fail(int unsigned r, int unsigned die, int unsigned mask);
    rb[r].failed |= mask & rb[r].mask;
    if ((mask & rb[r].mask) != 0) note_fail(r, die);
  endfunction

  // XRSP_RB_END: the sectors not rebuilt, the first failed member, the cause.
  function void rb_end(int unsigned r, output int unsigned left, output bit have_die,
                       output int unsigned die, output xor_cause_e cause);
    left = rb[r].mask & ~rb[r].rebuilt;
    have_die = rb[r].have_fail_die;
    die = rb[r].fail_die;
    cause = rb[r].buf_ecc ? XE_BUF_ECC : XE_NONE;
    if (cause != XE_NONE) n_err++;
    clear_rebuild(r);
  endfunction
endclass
