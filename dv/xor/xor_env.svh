// xor_env: drivers, buffer model and monitors of the XOR unit bench. Commands go out one
// at a time on the command port (random gaps); responses are taken with random
// backpressure and matched to what the reference model expects (kind, stripe or context,
// tag, cause, slot, mask, die); an unexpected response, a response that does not come, a
// response whose payload changes while it waits, or a READY before its pages have ended is
// an error. Taps and encode taps run from queues, one per cycle at most, with random gaps.
// The buffer model takes the unit's requests with random backpressure, answers reads in
// order after a random latency (double-bit errors where the test armed them) and checks
// that reads hit words the bench wrote, at most MAX_READS_OUT are outstanding, and writes
// land only in the slots of a read-out or rebuild in progress, each word once, with the
// words the model predicts.
class xor_env;
  typedef struct {
    int unsigned     id;
    xor_rsp_e        kind;
    int unsigned     idx;
    int unsigned     tag;
    bit              check_cause;
    xor_cause_e      cause;
    bit              check_slot;
    int unsigned     slot;
    bit              check_end;    // XRSP_RB_END: mask and die
    int unsigned     mask;
    bit              have_die;
    int unsigned     die;
    bit              check_words;  // XRSP_PARITY (every slot of frame) or XRSP_SECTOR (slot)
    bit              ecc_member;   // XRSP_TAKEN of a member with a double-bit error
    int unsigned     frame;
    longint unsigned after;        // not before this cycle (the command handshake)
  } exp_t;

  virtual xor_if vif;
  xor_ref_model model;

  // Knobs.
  int unsigned cmd_gap_max = 3;
  int unsigned rsp_ready_pct = 70;
  int unsigned buf_ready_pct = 75;
  int unsigned buf_lat_min = 1;
  int unsigned buf_lat_max = 6;
  int unsigned tap_gap_pct = 30;
  int unsigned enc_gap_pct = 50;

  longint unsigned cycle;
  semaphore cmd_lock;
  int unsigned next_id;
  int unsigned next_tag;
  exp_t exp_q[$];
  bit resolved[int unsigned];
  int unsigned n_rsp;

  // Buffer model.
  word_t mem[int unsigned];
  bit ecc_word[int unsigned];
  int unsigned write_ok[int unsigned];  // slot -> read-outs or rebuilds allowed to write it
  word_t expect_word[int unsigned];  // predicted word of a slot word being written
  int unsigned writes[int unsigned];  // writes of each word since it was armed
  typedef struct {
    word_t           data;
    bit              ecc;
    longint unsigned due;
  } rd_t;
  rd_t rd_q[$];
  int unsigned reads_out;
  int unsigned max_reads_out_seen;
  longint unsigned n_buf_reads;
  longint unsigned n_buf_writes;

  // Taps.
  buf_req_t tap_q[$];
  codec_job_t enc_q[$];
  longint unsigned n_taps;
  longint unsigned last_tap_cycle;
  longint unsigned last_enc_cycle;

  // Pulses seen.
  int unsigned n_parity_pulses;
  int unsigned n_rebuilt_pulses;
  int unsigned n_err_pulses;

  function new(virtual xor_if vif_i);
    vif = vif_i;
    model = new();
    cmd_lock = new(1);
  endfunction

  static function int unsigned key(int unsigned slot, int unsigned word);
    return slot * SLOT_WORDS + word;
  endfunction

  // Everything in flight is forgotten at a reset of the unit.
  function void reset_state();
    rd_q.delete();
    reads_out = 0;
    tap_q.delete();
    enc_q.delete();
    exp_q.delete();
    write_ok.delete();
    expect_word.delete();
    writes.delete();
    model.reset();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Processes.
  // ---------------------------------------------------------------------------------------
  task start();
    vif.cmd_valid = 0;
    vif.cmd = '0;
    vif.rsp_ready = 0;
    vif.tap_valid = 0;
    vif.tap = '0;
    vif.enc_valid = 0;
    vif.enc = '0;
    vif.breq_ready = 0;
    vif.brsp_valid = 0;
    vif.brsp = '0;
    fork
      edge_proc();
      drive_proc();
    join_none
  endtask

  // Rising edge: every handshake and pulse of the edge, in the order the specification
  // gives them effect (a tap of this edge is not seen by a command of this edge).
  task edge_proc();
    xor_rsp_t held;
    bit held_valid;
    held_valid = 0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        held_valid = 0;
        continue;
      end
      // Response port: payload stable while it waits.
      if (vif.rsp_valid) begin
        if (held_valid && vif.rsp !== held)
          xor_log::error($sformatf("response changed while waiting: %p then %p", held, vif.rsp));
        if (vif.rsp_ready) begin
          on_rsp(vif.rsp);
          held_valid = 0;
        end else begin
          held = vif.rsp;
          held_valid = 1;
        end
      end else if (held_valid) begin
        xor_log::error("response withdrawn before it was taken");
        held_valid = 0;
      end
      // Buffer port.
      if (vif.brsp_valid) begin
        if (reads_out == 0) xor_log::error("buffer model: read data with no read outstanding");
        else reads_out--;
      end
      if (vif.breq_valid && vif.breq_ready) on_buf_req(vif.breq);
      // Taps.
      if (vif.tap_valid) begin
        model.tap(vif.tap);
        mem[key(32'(vif.tap.slot), 32'(vif.tap.word))] = vif.tap.wdata;
        n_taps++;
        last_tap_cycle = cycle;
      end
      if (vif.enc_valid) begin
        model.enc(vif.enc);
        last_enc_cycle = cycle;
      end
      if (vif.parity_done === 1'b1) n_parity_pulses++;
      if (vif.sector_rebuilt === 1'b1) n_rebuilt_pulses++;
      if (vif.err === 1'b1) begin
        n_err_pulses++;
        xor_log::info($sformatf("err_o pulse %0d at cycle %0d", n_err_pulses, cycle));
      end
    end
  endtask

  // Falling edge: the bench's inputs for the next rising edge.
  task drive_proc();
    forever begin
      @(negedge vif.clk);
      vif.rsp_ready  = ($urandom % 100) < rsp_ready_pct;
      vif.breq_ready = ($urandom % 100) < buf_ready_pct;
      if (rd_q.size() != 0 && rd_q[0].due <= cycle) begin
        rd_t r;
        r = rd_q.pop_front();
        vif.brsp_valid = 1;
        vif.brsp.rdata = r.data;
        vif.brsp.ecc_err = r.ecc;
      end else begin
        vif.brsp_valid = 0;
        vif.brsp = '0;
      end
      if (tap_q.size() != 0 && ($urandom % 100) >= tap_gap_pct && vif.rst_n) begin
        vif.tap_valid = 1;
        vif.tap = tap_q.pop_front();
      end else begin
        vif.tap_valid = 0;
      end
      if (enc_q.size() != 0 && ($urandom % 100) >= enc_gap_pct && vif.rst_n) begin
        vif.enc_valid = 1;
        vif.enc = enc_q.pop_front();
      end else begin
        vif.enc_valid = 0;
      end
    end
  endtask

  function void on_buf_req(buf_req_t q);
    int unsigned k;
    k = key(32'(q.slot), 32'(q.word));
    if (q.we) begin
      n_buf_writes++;
      if (!write_ok.exists(32'(q.slot)) || 32'(q.word) >= XW) begin
        xor_log::error($sformatf(
                       "buffer model: write of slot %0d word %0d, not a target", q.slot, q.word));
        return;
      end
      writes[k]++;
      if (writes[k] > 1)
        xor_log::error(
            $sformatf("buffer model: slot %0d word %0d written %0d times", q.slot, q.word, writes[k]
            ));
      if (expect_word.exists(k) && q.wdata !== expect_word[k])
        xor_log::error($sformatf(
                       "buffer model: slot %0d word %0d written %h, expected %h",
                       q.slot,
                       q.word,
                       q.wdata,
                       expect_word[k]
                       ));
      mem[k] = q.wdata;
    end else begin
      rd_t r;
      longint unsigned lat;
      int unsigned lat32;
      n_buf_reads++;
      if (!mem.exists(k)) begin
        xor_log::error($sformatf(
                       "buffer model: read of slot %0d word %0d, never written", q.slot, q.word));
        r.data = '0;
      end else begin
        r.data = mem[k];
      end
      r.ecc = ecc_word.exists(k);
      lat32 = buf_lat_min + $urandom % (buf_lat_max - buf_lat_min + 1);
      lat   = longint'(lat32);
      r.due = cycle + lat;
      if (rd_q.size() != 0 && rd_q[$].due > r.due) r.due = rd_q[$].due;
      rd_q.push_back(r);
      reads_out++;
      if (reads_out > max_reads_out_seen) max_reads_out_seen = reads_out;
      if (reads_out > MAX_READS_OUT)
        xor_log::error($sformatf(
                       "buffer model: %0d reads outstanding, the receive space is %0d",
                       reads_out,
                       MAX_READS_OUT
                       ));
    end
  endfunction

  // Arms the words of slot as a write target with their predicted values.
  function void arm_slot(int unsigned slot, const ref word_t img[XW]);
    if (write_ok.exists(slot)) write_ok[slot]++;
    else write_ok[slot] = 1;
    for (int unsigned w = 0; w < n_xw; w++) begin
      expect_word[key(slot, w)] = img[w];
      writes[key(slot, w)] = 0;
    end
  endfunction

  // Lets the unit write slot (each word once) with values not checked.
  function void allow_slot(int unsigned slot);
    if (write_ok.exists(slot)) write_ok[slot]++;
    else write_ok[slot] = 1;
    for (int unsigned w = 0; w < n_xw; w++) writes[key(slot, w)] = 0;
  endfunction

  // Checks that every word of an armed slot was written once, and disarms it.
  function void check_slot_written(int unsigned slot, string what);
    for (int unsigned w = 0; w < n_xw; w++) begin
      if (writes[key(slot, w)] != 1)
        xor_log::error($sformatf(
                       "%s: slot %0d word %0d written %0d times before the response",
                       what,
                       slot,
                       w,
                       writes[key(
                           slot, w
                       )]
                       ));
      expect_word.delete(key(slot, w));
      writes.delete(key(slot, w));
    end
    if (write_ok.exists(slot)) begin
      if (write_ok[slot] > 1) write_ok[slot]--;
      else write_ok.delete(slot);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Responses.
  // ---------------------------------------------------------------------------------------
  function void on_rsp(xor_rsp_t r);
    int   hit;
    exp_t e;
    n_rsp++;
    hit = -1;
    foreach (exp_q[i]) begin
      if (exp_q[i].kind == r.kind && exp_q[i].idx == 32'(r.idx) &&
          (!exp_q[i].check_slot || exp_q[i].slot == 32'(r.slot))) begin
        hit = i;
        break;
      end
    end
    if (hit < 0) begin
      xor_log::error($sformatf(
                     "unexpected response %s idx %0d tag %0d cause %s slot %0d",
                     r.kind.name(),
                     r.idx,
                     r.tag,
                     r.cause.name(),
                     r.slot
                     ));
      return;
    end
    e = exp_q[hit];
    exp_q.delete(hit);
    if (cycle <= e.after)
      xor_log::error($sformatf(
                     "response %s idx %0d in the cycle of its command", r.kind.name(), r.idx));
    if (32'(r.tag) != e.tag)
      xor_log::error($sformatf(
                     "response %s idx %0d tag %0d, expected %0d", r.kind.name(), r.idx, r.tag, e.tag
                     ));
    if (r.kind == XRSP_READY) begin
      if (!model.ready_due(e.idx))
        xor_log::error($sformatf("XRSP_READY of stripe %0d before its counted pages ended", e.idx));
      e.check_cause = 1;
      e.cause = model.ready(e.idx);
    end
    // XRSP_TAKEN: the specification gives it no cause; one whose member word had a
    // double-bit error may carry XE_BUF_ECC (the member ended with a cause: err_o).
    if (r.kind == XRSP_TAKEN && r.cause != XE_NONE) begin
      if (e.ecc_member && r.cause == XE_BUF_ECC) model.n_err++;
      else
        xor_log::error($sformatf("XRSP_TAKEN of slot %0d with cause %s", r.slot, r.cause.name()));
    end
    if (e.check_cause && r.cause != e.cause)
      xor_log::error($sformatf(
                     "response %s idx %0d cause %s, expected %s",
                     r.kind.name(),
                     r.idx,
                     r.cause.name(),
                     e.cause.name()
                     ));
    if (e.check_end) begin
      if (32'(r.mask) != e.mask)
        xor_log::error(
            $sformatf(
            "XRSP_RB_END of context %0d: mask %h, expected %h (not rebuilt)", r.idx, r.mask, e.mask
            ));
      if (e.have_die && 32'(r.die) != e.die)
        xor_log::error($sformatf(
                       "XRSP_RB_END of context %0d: die %0d, expected %0d", r.idx, r.die, e.die));
    end
    if (e.check_words) begin
      if (r.kind == XRSP_PARITY) begin
        for (int unsigned k = 0; k < n_sectors; k++)
        check_slot_written(slot_of(e.frame, k), $sformatf("XRSP_PARITY of stripe %0d", e.idx));
      end else begin
        check_slot_written(e.slot, $sformatf("XRSP_SECTOR of context %0d", e.idx));
      end
    end
    resolved[e.id] = 1;
  endfunction

  function int unsigned expect_rsp(exp_t e, longint unsigned at);
    e.id = next_id++;
    e.after = at;
    exp_q.push_back(e);
    return e.id;
  endfunction

  function exp_t exp_of(xor_rsp_e kind, int unsigned idx, int unsigned tag);
    exp_t e;
    e.id = 0;
    e.check_cause = 0;
    e.cause = XE_NONE;
    e.check_slot = 0;
    e.slot = 0;
    e.check_end = 0;
    e.mask = 0;
    e.have_die = 0;
    e.die = 0;
    e.check_words = 0;
    e.ecc_member = 0;
    e.frame = 0;
    e.after = 0;
    e.kind = kind;
    e.idx = idx;
    e.tag = tag;
    return e;
  endfunction

  task wait_resolved(int unsigned id, int unsigned bound, string what);
    int unsigned n;
    n = 0;
    while (!resolved.exists(
        id
    ) && n < bound) begin
      @(posedge vif.clk);
      n++;
    end
    if (!resolved.exists(id))
      xor_log::error($sformatf("%s: no response in %0d cycles", what, bound));
  endtask

  // Waits until no response of the kind is still expected (bounded).
  task wait_kind_done(xor_rsp_e kind, int unsigned bound, string what);
    int unsigned n;
    bit pending;
    n = 0;
    do begin
      pending = 0;
      foreach (exp_q[i]) if (exp_q[i].kind == kind) pending = 1;
      if (pending) @(posedge vif.clk);
      n++;
    end while (pending && n < bound);
    if (pending)
      xor_log::error($sformatf("%s: %s still expected after %0d cycles", what, kind.name(), bound));
  endtask

  // ---------------------------------------------------------------------------------------
  // Commands. send() blocks until the handshake; the model sees the command at that edge.
  // ---------------------------------------------------------------------------------------
  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  task send(xor_cmd_t c, output longint unsigned at);
    cmd_lock.get();
    repeat ($urandom % (cmd_gap_max + 1)) @(negedge vif.clk);
    @(negedge vif.clk);
    vif.cmd_valid = 1;
    vif.cmd = c;
    forever begin
      @(posedge vif.clk);
      if (vif.cmd_ready) break;
    end
    // At the falling edge the cycle count is that of the handshake edge.
    @(negedge vif.clk);
    at = cycle;
    vif.cmd_valid = 0;
    vif.cmd = '0;
    cmd_lock.put();
  endtask

  function xor_cmd_t mk(xor_cmd_e kind, int unsigned idx);
    xor_cmd_t c;
    c = '0;
    c.kind = kind;
    c.idx = ($bits(c.idx))'(idx);
    c.tag = ($bits(c.tag))'(next_tag);
    next_tag++;
    return c;
  endfunction

  // XCMD_ADD; returns the cause the unit answered with (the model's, checked).
  task add(int unsigned s, int unsigned die, int unsigned frame, output xor_cause_e cause);
    xor_cmd_t c;
    int unsigned id;
    c = mk(XCMD_ADD, s);
    c.die = ($bits(c.die))'(die);
    c.frame = ($bits(c.frame))'(frame);
    send_add(c, s, die, frame, cause, id);
    wait_resolved(id, 2000, $sformatf("XCMD_ADD stripe %0d die %0d", s, die));
  endtask

  task send_add(xor_cmd_t c, int unsigned s, int unsigned die, int unsigned frame,
                output xor_cause_e cause, output int unsigned id);
    exp_t e;
    longint unsigned at;
    send(c, at);
    cause = model.add(s, die, frame);
    e = exp_of(XRSP_ADD, s, 32'(c.tag));
    e.check_cause = 1;
    e.cause = cause;
    id = expect_rsp(e, at);
  endtask

  task add_end(int unsigned s, int unsigned frame, bit keep);
    xor_cmd_t c;
    longint unsigned at;
    c = mk(XCMD_ADD_END, s);
    c.frame = ($bits(c.frame))'(frame);
    c.keep = keep;
    send(c, at);
    model.add_end(s, frame, keep);
  endtask

  // XCMD_CLOSE; returns the id of its XRSP_READY (cause decided at the response).
  task close(int unsigned s, int unsigned die, int unsigned count, output int unsigned id);
    xor_cmd_t c;
    longint unsigned at;
    c = mk(XCMD_CLOSE, s);
    c.die = ($bits(c.die))'(die);
    c.count = ($bits(c.count))'(count);
    send(c, at);
    model.close(s, die, count, 32'(c.tag));
    id = expect_rsp(exp_of(XRSP_READY, s, 32'(c.tag)), at);
  endtask

  // XCMD_PARITY into frame; the predicted words are armed at the handshake. Waits for
  // XRSP_PARITY; returns the cycles from the handshake to the response.
  task parity(int unsigned s, int unsigned frame, output int unsigned lat);
    xor_cmd_t c;
    exp_t e;
    int unsigned id;
    longint unsigned at;
    word_t img[PAGE_SECTORS][XW];
    c = mk(XCMD_PARITY, s);
    c.frame = ($bits(c.frame))'(frame);
    send(c, at);
    model.parity(s, img);
    for (int unsigned k = 0; k < n_sectors; k++) arm_slot(slot_of(frame, k), img[k]);
    e = exp_of(XRSP_PARITY, s, 32'(c.tag));
    e.check_words = 1;
    e.frame = frame;
    id = expect_rsp(e, at);
    wait_resolved(id, 20000, $sformatf("XCMD_PARITY stripe %0d", s));
    lat = int'(cycle - at);
  endtask

  task drop(int unsigned s, output int unsigned id);
    xor_cmd_t c;
    longint unsigned at;
    c = mk(XCMD_DROP, s);
    send(c, at);
    model.drop(s);
    id = expect_rsp(exp_of(XRSP_DROP, s, 32'(c.tag)), at);
  endtask

  task rb_start(int unsigned r, int unsigned frame, int unsigned mask, int unsigned count);
    xor_cmd_t c;
    longint unsigned at;
    c = mk(XCMD_RB_START, r);
    c.frame = ($bits(c.frame))'(frame);
    c.mask = ($bits(c.mask))'(mask);
    c.count = ($bits(c.count))'(count);
    send(c, at);
    model.rb_start(r, frame, mask, count, 32'(c.tag));
  endtask

  // XCMD_RB_MEMBER of the sector in slot; returns the id of its XRSP_TAKEN and the cycles
  // from the handshake to it.
  task rb_member(int unsigned r, int unsigned die, int unsigned slot, output int unsigned id_taken);
    xor_cmd_t c;
    exp_t e;
    longint unsigned at;
    word_t words[XW];
    word_t img[XW];
    bit ecc;
    int unsigned sector;
    c = mk(XCMD_RB_MEMBER, r);
    c.die = ($bits(c.die))'(die);
    c.slot = ($bits(c.slot))'(slot);
    sector = slot % PAGE_SECTORS;
    ecc = 0;
    for (int unsigned w = 0; w < n_xw; w++) begin
      words[w] = mem.exists(key(slot, w)) ? mem[key(slot, w)] : '0;
      if (ecc_word.exists(key(slot, w))) ecc = 1;
    end
    send(c, at);
    e = exp_of(XRSP_TAKEN, r, 32'(c.tag));
    e.check_slot = 1;
    e.slot = slot;
    e.ecc_member = ecc;
    id_taken = expect_rsp(e, at);
    if (model.rb_member(r, die, sector, words, ecc, img)) begin
      int unsigned out_slot;
      out_slot = slot_of(model.rb[r].frame, sector);
      arm_slot(out_slot, img);
      e = exp_of(XRSP_SECTOR, r, 32'(c.tag));
      e.check_slot = 1;
      e.slot = out_slot;
      e.check_words = 1;
      void'(expect_rsp(e, at));
    end
  endtask

  task rb_fail(int unsigned r, int unsigned die, int unsigned mask);
    xor_cmd_t c;
    longint unsigned at;
    c = mk(XCMD_RB_FAIL, r);
    c.die = ($bits(c.die))'(die);
    c.mask = ($bits(c.mask))'(mask);
    send(c, at);
    model.rb_fail(r, die, mask);
  endtask

  task rb_end(int unsigned r, output int unsigned id);
    xor_cmd_t c;
    exp_t e;
    longint unsigned at;
    int unsigned left;
    bit have_die;
    int unsigned die;
    xor_cause_e cause;
    c = mk(XCMD_RB_END, r);
    send(c, at);
    model.rb_end(r, left, have_die, die, cause);
    e = exp_of(XRSP_RB_END, r, 32'(c.tag));
    e.check_cause = 1;
    e.cause = cause;
    e.check_end = 1;
    e.mask = left;
    e.have_die = have_die;
    e.die = die;
    id = expect_rsp(e, at);
  endtask

  // ---------------------------------------------------------------------------------------
  // Taps of a page: every sector (in random order), words 0 .. DW - 1, and the metadata words
  // when the page has its metadata in the slot (with random bytes past the metadata, which
  // the unit must not accumulate), plus a few words past XW (CRC and parity area, ignored);
  // the encode job of each sector after its words (its meta ignored with meta_in_slot).
  // ---------------------------------------------------------------------------------------
  function void page_taps(xor_page p, ref buf_req_t q[$], ref codec_job_t jq[$]);
    int unsigned order[PAGE_SECTORS];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      int unsigned s;
      int unsigned nw;
      codec_job_t  j;
      s  = order[i];
      nw = p.meta_in_slot ? XW : DW;
      // Words 0 .. nw - 1, then now and then a word at XW (outside the XOR words).
      for (int unsigned i = 0; i < nw + ((($urandom % 4) == 0) ? 1 : 0); i++) begin
        buf_req_t t;
        int unsigned w;
        w = (i < nw) ? i : XW;
        t = '0;
        t.we = 1;
        t.slot = ($bits(t.slot))'(slot_of(p.frame, s));
        t.word = ($bits(t.word))'(w);
        if (w < DW) t.wdata = p.img[s][w];
        else if (w < XW) t.wdata = p.img[s][w] | (rand_word() & ~word_mask(w));
        else t.wdata = rand_word();
        if (w < SLOT_WORDS) q.push_back(t);
      end
      j = '0;
      j.mode = CODEC_ENC;
      j.slot = ($bits(j.slot))'(slot_of(p.frame, s));
      j.sector = ($bits(j.sector))'(s);
      j.meta_in_slot = p.meta_in_slot;
      j.meta = p.meta_in_slot ? rand_meta() : p.meta[s];
      jq.push_back(j);
    end
  endfunction

  // Merges the taps of several pages into the tap queue, interleaved at random.
  buf_req_t   pq [NUM_DIES+1][$];
  codec_job_t pjq[NUM_DIES+1][$];

  function void queue_taps(xor_page pages[$]);
    int unsigned live;
    if (pages.size() > NUM_DIES + 1) xor_log::error("queue_taps: too many pages");
    foreach (pages[i]) begin
      pq[i].delete();
      pjq[i].delete();
      page_taps(pages[i], pq[i], pjq[i]);
    end
    live = pages.size();
    while (live != 0) begin
      int unsigned i;
      i = $urandom % pages.size();
      if (pq[i].size() == 0 && pjq[i].size() == 0) continue;
      if (pq[i].size() != 0) tap_q.push_back(pq[i].pop_front());
      if (pjq[i].size() != 0 && (pq[i].size() == 0 || ($urandom % 8) == 0))
        enc_q.push_back(pjq[i].pop_front());
      if (pq[i].size() == 0 && pjq[i].size() == 0) live--;
    end
  endfunction

  // Waits until every queued tap and encode job has been taken, then one more cycle.
  task drain_taps(int unsigned bound = 200000);
    int unsigned n;
    n = 0;
    while ((tap_q.size() != 0 || enc_q.size() != 0 || vif.tap_valid || vif.enc_valid) &&
           n < bound) begin
      @(posedge vif.clk);
      n++;
    end
    if (tap_q.size() != 0 || enc_q.size() != 0) xor_log::error("taps not drained");
    @(posedge vif.clk);
  endtask

  // Writes a member's sector image into slot (words 0 .. XW - 1, random bytes past the
  // metadata and in the words after XW, as a corrected slot holds CRC and parity there).
  function void put_member(int unsigned slot, const ref word_t img[XW]);
    for (int unsigned w = 0; w < n_slot_words; w++) begin
      if (w < XW) mem[key(slot, w)] = img[w] | (rand_word() & ~word_mask(w));
      else mem[key(slot, w)] = rand_word();
      if (ecc_word.exists(key(slot, w))) ecc_word.delete(key(slot, w));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Level outputs against the model, at a quiet point.
  // ---------------------------------------------------------------------------------------
  function void check_levels(string what);
    for (int unsigned s = 0; s < NUM_STRIPES; s++) begin
      if (vif.stripe_open[s] !== model.st[s].open)
        xor_log::error(
            $sformatf(
            "%s: stripe_open[%0d] %b, expected %b", what, s, vif.stripe_open[s], model.st[s].open));
      if (vif.stripe_closing[s] !== (model.st[s].closing && !model.st[s].ready_sent))
        xor_log::error($sformatf("%s: stripe_closing[%0d] %b", what, s, vif.stripe_closing[s]));
      if (vif.stripe_broken[s] !== model.st[s].broken)
        xor_log::error($sformatf(
                       "%s: stripe_broken[%0d] %b, expected %b",
                       what,
                       s,
                       vif.stripe_broken[s],
                       model.st[s].broken
                       ));
    end
    for (int unsigned r = 0; r < NUM_REBUILDS; r++) begin
      if (vif.rebuild_busy[r] !== model.rb[r].busy)
        xor_log::error(
            $sformatf(
            "%s: rebuild_busy[%0d] %b, expected %b", what, r, vif.rebuild_busy[r], model.rb[r].busy
            ));
    end
  endfunction

  // End of a test: nothing expected is missing, the pulses match the responses.
  function void final_check();
    foreach (exp_q[i])
    xor_log::error($sformatf(
                   "expected response %s idx %0d (tag %0d) never came",
                   exp_q[i].kind.name(),
                   exp_q[i].idx,
                   exp_q[i].tag
                   ));
    if (n_parity_pulses != model.n_parity)
      xor_log::error(
          $sformatf(
          "parity_done_o pulsed %0d times for %0d read-outs", n_parity_pulses, model.n_parity));
    if (n_rebuilt_pulses != model.n_rebuilt)
      xor_log::error(
          $sformatf(
          "sector_rebuilt_o pulsed %0d times for %0d sectors", n_rebuilt_pulses, model.n_rebuilt));
    if (n_err_pulses != model.n_err)
      xor_log::error(
          $sformatf(
          "err_o pulsed %0d times for %0d refused or failed commands", n_err_pulses, model.n_err));
  endfunction
endclass
