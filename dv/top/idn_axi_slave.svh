// idn_axi_slave: AXI4 slave memory model on the block's master port (host clock). Sparse
// host memory; per-burst latency random in [lat_min, lat_max] or fixed (lat_fixed) host
// cycles from AR to the first R beat and from the last W beat to B (or a write-response
// latency of its own, b_lat_min..b_lat_max); random ready and valid gaps for backpressure;
// SLVERR or DECERR by address range or at random. Read bursts are returned in any order
// between IDs, and with r_interleave_pct their beats interleave
// across IDs (at each beat, that chance of switching to another due burst). A write
// burst's bytes become visible in host memory at its B response, not at WLAST, so a
// completion written before its data's responses reads stale data; the host memory keeps
// the address and response cycles the scoreboard's ordering check needs. Knobs for the
// ordering tests: B responses held until a cycle (hold_b), read bursts of an address range
// held while r_hold is set (counted in r_hold_seen when their address arrives), and
// ar_stall (no read address accepted). Response stalls for the time-out tests
// (add_stall): chosen transactions, by address range, by count (the next n matching
// transactions) or every one on one ID, get their response (the R beats of a read, the B
// of a write) never, or late (a given number of host cycles after the address handshake
// for a read, after the last W beat for a write); each stalled transaction is logged
// (stall_log: read or write, ID, address, cycle, late or never, delivered) and counted
// (n_stalled, n_late_delivered). A late write's bytes become visible at its late B, as for
// any write. Ready withholding for the stall tests (hold_ready): the next valid presented
// on AR, AW or W sees its ready low for a given number of host cycles from the first cycle
// it is presented (then the channel's normal ready); each hold that ran its length with the
// valid presented throughout is counted (n_ready_held). Class checks of the master: W beat
// count and WLAST, bursts not crossing 4 KiB, outstanding bursts within
// axi_max_reads/writes, IDs distinct. Drives at the falling edge and samples handshakes
// just after it, so every sampled handshake is the one the next rising edge completes.
class idn_axi_slave;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
    logic [1:0]      resp;
    int unsigned     seq;
    longint unsigned aw_cycle;
    int              stall;     // index in stall_log, -1: not stalled
  } burst_t;

  // A response stall rule: transactions of the direction that overlap [lo, hi) (any
  // address with any_addr) and carry the ID (any ID with any_id); count: how many more it
  // takes (0: every one); delay 0: no response ever, else the host cycles until it comes.
  typedef struct {
    bit              on_read;
    bit              any_addr;
    longint unsigned lo;
    longint unsigned hi;
    bit              any_id;
    int unsigned     id;
    int unsigned     count;
    longint unsigned delay;
  } stall_rule_t;

  typedef struct {
    bit              is_read;
    int unsigned     id;
    longint unsigned addr;
    longint unsigned at;
    longint unsigned delay;
    bit              delivered;
    longint unsigned delivered_at;
  } stall_rec_t;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
    bit              on_read;
    bit              on_write;
  } err_range_t;

  typedef struct {
    realtime         at;
    longint unsigned addr;
  } aw_rec_t;

  localparam real HOST_PERIOD_PS = 2000.0;

  virtual idn_axi_if vif;
  idn_host_mem mem;

  // Knobs.
  int unsigned lat_min = 4;
  int unsigned lat_max = 40;
  bit fixed_lat = 1'b0;
  int unsigned lat_fixed = 125;
  // Write responses only: with b_lat_max != 0, B comes a random [b_lat_min, b_lat_max] host
  // cycles after the last W beat, whatever the read latency.
  int unsigned b_lat_min = 0;
  int unsigned b_lat_max = 0;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  int unsigned rand_err_permille = 0;
  err_range_t err_ranges[$];
  int unsigned r_interleave_pct = 0;
  longint unsigned b_hold_until = 0;  // no B response before this cycle
  bit r_hold;  // read bursts inside [r_hold_lo, r_hold_hi) wait while set
  longint unsigned r_hold_lo;
  longint unsigned r_hold_hi;
  int unsigned r_hold_seen;  // read addresses accepted inside the held range
  bit ar_stall;  // AR ready low while set
  stall_rule_t stall_rules[$];
  stall_rec_t stall_log[$];
  int unsigned n_stalled;
  int unsigned n_late_delivered;
  // Ready holds, per channel (RH_AR, RH_AW, RH_W): the armed length (0: none), the cycle a
  // running hold ends (0: none running), and the holds that ran their length.
  localparam int unsigned RH_AR = 0;
  localparam int unsigned RH_AW = 1;
  localparam int unsigned RH_W = 2;
  longint unsigned rh_len[3];
  longint unsigned rh_until[3];
  bit rh_broken[3];  // the valid fell during the hold (an AXI rule broken by the master)
  int unsigned n_ready_held[3];

  // Statistics.
  longint unsigned cycle;
  longint unsigned data_lo = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned rd_data_bytes;
  longint unsigned rd_data_first;
  longint unsigned rd_data_last;
  longint unsigned wr_data_bytes;
  int unsigned slverr_count;
  int unsigned decerr_count;
  bit record_aw;
  aw_rec_t aw_log[$];
  bit check_wr_allowed;
  bit wr_allowed[longint unsigned];  // 64-byte granules the block may write
  int unsigned wr_outside;

  // State.
  burst_t rq[$];
  burst_t rcur;
  bit rcur_valid;
  bit r_presenting;
  burst_t wq[$];  // address accepted, data incomplete, in AW order
  burst_t bq[$];  // data complete, waiting for B
  burst_t bcur;
  bit b_presenting;
  axi_w_t wbeats[$];
  // OKAY bytes of each write burst (by seq) until its B response makes them visible.
  longint unsigned wbuf_addr[int unsigned][$];
  byte unsigned wbuf_data[int unsigned][$];
  int unsigned wbuf_beat[int unsigned][$];
  int unsigned burst_seq;
  int unsigned n_interleaved;  // switches away from a burst with beats still to send
  int unsigned rd_out;
  int unsigned wr_out;
  int unsigned rd_out_peak;  // most read and write bursts outstanding at once
  int unsigned wr_out_peak;
  // Descriptor-fetch watch: reads inside four equal regions from fetch_base (one per ring)
  // are logged as one ring index per 64-byte descriptor, in address-handshake order.
  bit fetch_watch;
  longint unsigned fetch_base;
  longint unsigned fetch_step;
  int unsigned fetch_log[$];
  bit rd_id_busy[int unsigned];
  bit wr_id_busy[int unsigned];

  // Snapshot of the handshakes the next rising edge completes.
  bit s_ar, s_aw, s_w, s_r, s_b;
  axi_ax_t s_ar_pl, s_aw_pl;
  axi_w_t s_w_pl;

  function new(virtual idn_axi_if vif_i, idn_host_mem mem_i);
    vif = vif_i;
    mem = mem_i;
    // Read interleaving for any test: +AXI_R_INTERLEAVE=<percent>.
    void'($value$plusargs("AXI_R_INTERLEAVE=%d", r_interleave_pct));
  endfunction

  function void add_error_range(longint unsigned lo, longint unsigned hi, logic [1:0] resp,
                                bit on_read, bit on_write);
    err_range_t e;
    e.lo = lo;
    e.hi = hi;
    e.resp = resp;
    e.on_read = on_read;
    e.on_write = on_write;
    err_ranges.push_back(e);
  endfunction

  function void clear_error_ranges();
    err_ranges.delete();
  endfunction

  // Response stall of the transactions that match (see stall_rule_t); delay 0: never.
  function void add_stall(bit on_read, longint unsigned lo, longint unsigned hi, int unsigned count,
                          longint unsigned delay, bit any_addr = 0, bit any_id = 1,
                          int unsigned id = 0);
    stall_rule_t r;
    r.on_read = on_read;
    r.any_addr = any_addr;
    r.lo = lo;
    r.hi = hi;
    r.any_id = any_id;
    r.id = id;
    r.count = count;
    r.delay = delay;
    stall_rules.push_back(r);
  endfunction

  function void clear_stalls();
    stall_rules.delete();
  endfunction

  // Every response withheld for good (a stall without delay) is given now, as a late
  // response; the stall rules are dropped.
  function void release_never();
    stall_rules.delete();
    foreach (stall_log[k]) if (stall_log[k].delay == 0) stall_log[k].delay = 1;
    foreach (rq[i]) if (rq[i].due == NEVER) rq[i].due = cycle;
    foreach (bq[i]) if (bq[i].due == NEVER) bq[i].due = cycle;
  endfunction

  // The next valid of channel ch (RH_AR, RH_AW, RH_W) waits cycles host cycles for its ready.
  function void hold_ready(int unsigned ch, longint unsigned cycles);
    rh_len[ch] = cycles;
  endfunction

  // Ready of channel ch this cycle (valid: the master's valid before this edge): low through
  // a running hold; a hold armed starts at the first cycle the valid is presented.
  function bit ready_held(int unsigned ch, bit valid);
    if (rh_until[ch] == 0 && rh_len[ch] != 0 && valid) begin
      rh_until[ch] = cycle + rh_len[ch];
      rh_len[ch] = 0;
      rh_broken[ch] = 0;
    end
    if (rh_until[ch] == 0) return 0;
    if (!valid) rh_broken[ch] = 1;
    if (cycle < rh_until[ch]) return 1;
    if (!rh_broken[ch]) n_ready_held[ch]++;
    else
      idn_dv_log::error($sformatf("axi: valid of channel %0d withdrawn while its ready was held", ch
                        ));
    rh_until[ch] = 0;
    return 0;
  endfunction

  // The stall of a transaction at its address handshake: its stall_log index, or -1. A
  // rule with a count is used up by the transactions it takes.
  function int take_stall(bit is_read, int unsigned id, longint unsigned lo, longint unsigned hi);
    foreach (stall_rules[i]) begin
      stall_rec_t rec;
      if (stall_rules[i].on_read != is_read) continue;
      if (!stall_rules[i].any_addr && !(lo < stall_rules[i].hi && hi > stall_rules[i].lo)) continue;
      if (!stall_rules[i].any_id && stall_rules[i].id != id) continue;
      rec.is_read = is_read;
      rec.id = id;
      rec.addr = lo;
      rec.at = cycle;
      rec.delay = stall_rules[i].delay;
      rec.delivered = 0;
      rec.delivered_at = 0;
      stall_log.push_back(rec);
      n_stalled++;
      if (stall_rules[i].count != 0) begin
        stall_rules[i].count--;
        if (stall_rules[i].count == 0) stall_rules.delete(i);
      end
      return stall_log.size() - 1;
    end
    return -1;
  endfunction

  // When a stalled transaction's response is due (from ref, its address handshake for a
  // read, its last W beat for a write).
  function longint unsigned stall_due(int k, longint unsigned ref_cycle);
    if (stall_log[k].delay == 0) return NEVER;
    return ref_cycle + stall_log[k].delay;
  endfunction

  function void note_delivered(int k);
    if (k < 0) return;
    stall_log[k].delivered = 1;
    stall_log[k].delivered_at = cycle;
    n_late_delivered++;
  endfunction

  // Stalled transactions whose response has not come yet.
  function int unsigned stalls_open();
    int unsigned n;
    n = 0;
    foreach (stall_log[i]) if (!stall_log[i].delivered) n++;
    return n;
  endfunction

  function logic [1:0] resp_for(longint unsigned lo, longint unsigned hi, bit is_read);
    foreach (err_ranges[i]) begin
      if (lo < err_ranges[i].hi && hi > err_ranges[i].lo &&
          ((is_read && err_ranges[i].on_read) || (!is_read && err_ranges[i].on_write))) begin
        return err_ranges[i].resp;
      end
    end
    if (rand_err_permille != 0 && ($urandom % 1000) < rand_err_permille) begin
      return ($urandom % 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  // Hold every B response for cycles host cycles from now.
  function void hold_b(int unsigned cycles);
    b_hold_until = cycle + cycles;
  endfunction

  function bit read_held(burst_t b);
    return r_hold && b.addr >= r_hold_lo && b.addr < r_hold_hi;
  endfunction

  function int unsigned latency();
    if (fixed_lat) return lat_fixed;
    return lat_min + ($urandom % (lat_max - lat_min + 1));
  endfunction

  function int unsigned b_latency();
    if (b_lat_max == 0) return latency();
    return b_lat_min + ($urandom % (b_lat_max - b_lat_min + 1));
  endfunction

  static function bit pct(int unsigned p);
    return ($urandom % 100) < p;
  endfunction

  function longint unsigned beat_addr(burst_t b, int unsigned beat);
    longint unsigned aligned;
    aligned = b.addr & ~longint'(BUS_BYTES - 1);
    return (beat == 0) ? b.addr : aligned + beat * BUS_BYTES;
  endfunction

  static function int unsigned first_strb(logic [BUS_BYTES-1:0] strb);
    for (int unsigned j = 0; j < BUS_BYTES; j++) if (strb[j]) return j;
    return 0;
  endfunction

  function void allow_writes(longint unsigned addr, int unsigned bytes);
    if (bytes == 0) return;
    for (longint unsigned g = addr >> 6; g <= (addr + bytes - 1) >> 6; g++) wr_allowed[g] = 1;
  endfunction

  function void check_burst(axi_ax_t ax, string ch);
    longint unsigned first;
    longint unsigned last;
    first = longint'(ax.addr) & ~longint'(BUS_BYTES - 1);
    last  = first + (longint'(ax.len) + 1) * BUS_BYTES - 1;
    if ((first >> 12) != (last >> 12)) begin
      idn_dv_log::error($sformatf(
                        "axi: %s burst crosses 4 KiB: addr %h len %0d", ch, ax.addr, ax.len));
    end
    if (ax.burst != AXI_BURST_INCR) idn_dv_log::error($sformatf("axi: %s burst not INCR", ch));
    if (32'(ax.size) != BUS_SIZE)
      idn_dv_log::error($sformatf("axi: %s size %0d not full width", ch, ax.size));
  endfunction

  function void reset_state();
    rq.delete();
    wq.delete();
    bq.delete();
    wbeats.delete();
    wbuf_addr.delete();
    wbuf_data.delete();
    wbuf_beat.delete();
    mem.drop_open_writes();
    rcur_valid = 0;
    r_presenting = 0;
    b_presenting = 0;
    rd_out = 0;
    wr_out = 0;
    rd_id_busy.delete();
    wr_id_busy.delete();
    stall_rules.delete();
    foreach (stall_log[i]) stall_log[i].delivered = 1;
    foreach (rh_len[i]) begin
      rh_len[i]   = 0;
      rh_until[i] = 0;
    end
    s_ar = 0;
    s_aw = 0;
    s_w  = 0;
    s_r  = 0;
    s_b  = 0;
  endfunction

  // Apply the handshakes sampled before the last rising edge.
  function void apply_handshakes();
    if (s_ar) begin
      burst_t b;
      check_burst(s_ar_pl, "read");
      if (32'(s_ar_pl.id) >= CFG.axi_max_reads)
        idn_dv_log::error($sformatf("axi: read ID %0d not below axi_max_reads", s_ar_pl.id));
      if (rd_id_busy.exists(s_ar_pl.id))
        idn_dv_log::error($sformatf("axi: read ID %0d already outstanding", s_ar_pl.id));
      rd_id_busy[s_ar_pl.id] = 1;
      if (fetch_watch && s_ar_pl.addr >= fetch_base && s_ar_pl.addr < fetch_base + 4 * fetch_step)
      begin
        int unsigned ring;
        int unsigned descs;
        ring  = int'((s_ar_pl.addr - fetch_base) / fetch_step);
        descs = ((32'(s_ar_pl.len) + 1) << s_ar_pl.size) / 64;
        for (int unsigned i = 0; i < descs; i++) fetch_log.push_back(ring);
      end
      rd_out++;
      if (rd_out > rd_out_peak) rd_out_peak = rd_out;
      if (rd_out > CFG.axi_max_reads)
        idn_dv_log::error($sformatf("axi: %0d reads outstanding", rd_out));
      b.id = s_ar_pl.id;
      b.addr = s_ar_pl.addr;
      b.len = s_ar_pl.len;
      b.beat = 0;
      b.due = cycle + latency();
      b.resp = resp_for(b.addr, b.addr + (b.len + 1) * BUS_BYTES, 1'b1);
      b.stall = take_stall(1'b1, b.id, b.addr, burst_end(b));
      if (b.stall >= 0) b.due = stall_due(b.stall, cycle);
      if (read_held(b)) r_hold_seen++;
      rq.push_back(b);
    end
    if (s_r) begin
      if (rcur.addr >= data_lo) begin
        if (rd_data_bytes == 0) rd_data_first = cycle;
        rd_data_bytes += BUS_BYTES;
        rd_data_last = cycle;
      end
      r_presenting = 0;
      if (rcur.beat == rcur.len) begin
        rcur_valid = 0;
        note_delivered(rcur.stall);
        rd_id_busy.delete(rcur.id);
        rd_out--;
      end else begin
        rcur.beat++;
      end
    end
    if (s_aw) begin
      burst_t b;
      check_burst(s_aw_pl, "write");
      if (32'(s_aw_pl.id) >= CFG.axi_max_writes)
        idn_dv_log::error($sformatf("axi: write ID %0d not below axi_max_writes", s_aw_pl.id));
      if (wr_id_busy.exists(s_aw_pl.id))
        idn_dv_log::error($sformatf("axi: write ID %0d already outstanding", s_aw_pl.id));
      wr_id_busy[s_aw_pl.id] = 1;
      wr_out++;
      if (wr_out > wr_out_peak) wr_out_peak = wr_out;
      if (wr_out > CFG.axi_max_writes)
        idn_dv_log::error($sformatf("axi: %0d writes outstanding", wr_out));
      b.id = s_aw_pl.id;
      b.addr = s_aw_pl.addr;
      b.len = s_aw_pl.len;
      b.beat = 0;
      b.due = 0;
      b.resp = resp_for(b.addr, b.addr + (b.len + 1) * BUS_BYTES, 1'b0);
      b.seq = burst_seq++;
      b.aw_cycle = cycle;
      b.stall = take_stall(1'b0, b.id, b.addr, burst_end(b));
      mem.note_aw(b.addr, burst_end(b), cycle);
      if (record_aw) begin
        aw_rec_t r;
        r.at   = $realtime + HOST_PERIOD_PS / 2.0 - 1.0;  // the rising edge of the handshake
        r.addr = b.addr;
        aw_log.push_back(r);
      end
      wq.push_back(b);
    end
    if (s_w) wbeats.push_back(s_w_pl);
    if (s_b) begin
      b_presenting = 0;
      note_delivered(bcur.stall);
      wr_id_busy.delete(bcur.id);
      wr_out--;
      // The burst's bytes become visible with its response.
      begin
        longint unsigned ca[$];
        byte unsigned cd[$];
        int unsigned cb[$];
        if (wbuf_addr.exists(bcur.seq)) begin
          ca = wbuf_addr[bcur.seq];
          cd = wbuf_data[bcur.seq];
          cb = wbuf_beat[bcur.seq];
        end
        mem.commit_burst(bcur.addr, burst_end(bcur), bcur.aw_cycle, cycle, ca, cd, cb);
      end
      wbuf_addr.delete(bcur.seq);
      wbuf_data.delete(bcur.seq);
      wbuf_beat.delete(bcur.seq);
    end
  endfunction

  // End (exclusive) of the bytes a burst covers.
  function longint unsigned burst_end(burst_t b);
    return (b.addr & ~longint'(BUS_BYTES - 1)) + (longint'(b.len) + 1) * BUS_BYTES;
  endfunction

  // Write the buffered W beats into the oldest bursts whose address is known.
  function void absorb_write_data();
    while (wbeats.size() != 0 && wq.size() != 0) begin
      axi_w_t w;
      longint unsigned a;
      longint unsigned base;
      w = wbeats.pop_front();
      a = beat_addr(wq[0], wq[0].beat);
      base = a & ~longint'(BUS_BYTES - 1);
      if (check_wr_allowed && w.strb != 0 && !wr_allowed.exists(
              (base + first_strb(w.strb)) >> 6
          )) begin
        wr_outside++;
        if (wr_outside <= 10)
          idn_dv_log::error($sformatf(
                            "axi: write to %h, outside every posted buffer and the %s",
                            base + first_strb(
                                w.strb
                            ),
                            "completion ring"
                            ));
      end
      if (wq[0].resp == AXI_RESP_OKAY) begin
        for (int unsigned j = 0; j < BUS_BYTES; j++) begin
          if (w.strb[j]) begin
            wbuf_addr[wq[0].seq].push_back(base + j);
            wbuf_data[wq[0].seq].push_back(w.data[8*j+:8]);
            wbuf_beat[wq[0].seq].push_back(wq[0].beat);
          end
        end
      end
      if (wq[0].addr >= data_lo) wr_data_bytes += BUS_BYTES;
      if (w.last != (wq[0].beat == wq[0].len)) begin
        idn_dv_log::error(
            $sformatf(
            "axi: WLAST %0d on beat %0d of a %0d-beat burst", w.last, wq[0].beat, wq[0].len + 1));
      end
      if (wq[0].beat == wq[0].len) begin
        burst_t b;
        b = wq.pop_front();
        b.due = (b.stall >= 0) ? stall_due(b.stall, cycle) : cycle + b_latency();
        bq.push_back(b);
      end else begin
        wq[0].beat++;
      end
    end
  endfunction

  task run();
    // Writes below the data region are the completion ring's.
    mem.cpl_lo = 0;
    mem.cpl_hi = data_lo;
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        reset_state();
        vif.rsp <= '0;
        continue;
      end
      apply_handshakes();
      absorb_write_data();
      drive();
      #1;
      sample ();
    end
  endtask

  function void drive();
    axi_rsp_t rsp;
    rsp = '0;
    // Read data.
    if (!r_presenting) begin
      // Interleave across IDs: put the current burst back among the due ones.
      int unsigned left_id;
      bit left;
      left = 0;
      if (rcur_valid && r_interleave_pct != 0 && pct(r_interleave_pct)) begin
        rq.push_back(rcur);
        rcur_valid = 0;
        left = 1;
        left_id = rcur.id;
      end
      if (!rcur_valid) begin
        int due_idx[$];
        foreach (rq[i]) if (rq[i].due <= cycle && !read_held(rq[i])) due_idx.push_back(i);
        if (due_idx.size() != 0) begin
          int k;
          k = due_idx[$urandom%due_idx.size()];
          rcur = rq[k];
          rq.delete(k);
          rcur_valid = 1;
          if (left && rcur.id != left_id) n_interleaved++;
        end
      end
      if (rcur_valid && pct(r_valid_pct)) r_presenting = 1;
    end
    if (r_presenting) begin
      longint unsigned a;
      longint unsigned base;
      a = beat_addr(rcur, rcur.beat);
      base = a & ~longint'(BUS_BYTES - 1);
      rsp.r_valid = 1'b1;
      rsp.r.id = rcur.id;
      rsp.r.resp = rcur.resp;
      rsp.r.last = (rcur.beat == rcur.len);
      for (int unsigned j = 0; j < BUS_BYTES; j++) rsp.r.data[8*j+:8] = mem.read8(base + j);
      if (rcur.beat == 0 && rcur.resp == AXI_RESP_SLVERR) slverr_count++;
      if (rcur.beat == 0 && rcur.resp == AXI_RESP_DECERR) decerr_count++;
    end
    // Write responses.
    if (!b_presenting && bq.size() != 0) begin
      int due_idx[$];
      foreach (bq[i]) if (bq[i].due <= cycle) due_idx.push_back(i);
      if (due_idx.size() != 0 && cycle >= b_hold_until && pct(b_valid_pct)) begin
        int k;
        k = due_idx[$urandom%due_idx.size()];
        bcur = bq[k];
        bq.delete(k);
        b_presenting = 1;
        if (bcur.resp == AXI_RESP_SLVERR) slverr_count++;
        if (bcur.resp == AXI_RESP_DECERR) decerr_count++;
      end
    end
    if (b_presenting) begin
      rsp.b_valid = 1'b1;
      rsp.b.id = bcur.id;
      rsp.b.resp = bcur.resp;
    end
    rsp.ar_ready = !ready_held(RH_AR, vif.req.ar_valid) && !ar_stall && pct(ar_ready_pct);
    rsp.aw_ready = !ready_held(RH_AW, vif.req.aw_valid) && pct(aw_ready_pct);
    rsp.w_ready  = !ready_held(RH_W, vif.req.w_valid) && pct(w_ready_pct);
    vif.rsp <= rsp;
  endfunction

  function void sample ();
    axi_req_t req;
    axi_rsp_t rsp;
    req = vif.req;
    rsp = vif.rsp;
    s_ar = req.ar_valid && rsp.ar_ready;
    s_aw = req.aw_valid && rsp.aw_ready;
    s_w = req.w_valid && rsp.w_ready;
    s_r = rsp.r_valid && req.r_ready;
    s_b = rsp.b_valid && req.b_ready;
    s_ar_pl = req.ar;
    s_aw_pl = req.aw;
    s_w_pl = req.w;
  endfunction

  function bit idle();
    return rq.size() == 0 && wq.size() == 0 && bq.size() == 0 && !rcur_valid && !b_presenting;
  endfunction
endclass
