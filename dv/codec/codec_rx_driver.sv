// codec_rx_driver: drives one decode port of idn_codec as a PHY adapter does, for the tests
// that need more than the bench top's streamer: the receive stream and the job queue of
// the port run apart, so a sector's stream may overlap an earlier sector's job, a stream
// may go past the codeword into its stride tail, a stream may be cut (the adapter stopped)
// and a sector may get no job, a discard job or a job with a wrong seq. Sectors are
// numbered by the port's sector sequence (seq), from zero after every flush. The flush
// request is a level held until the codec's acknowledge, then dropped; each wait is bounded.
// Streams: one group of dq_beats bytes per transfer, valid held until ready, random idle
// cycles between groups and sectors. A job is offered only after its sector's stream has
// ended, and, with overlap_groups set, only after that many groups of the next stream (or
// once that stream has been held for STALL_GO cycles: a codec may hold a stream until an
// earlier job comes, and the adapter's job queue does not wait for its stream).
class codec_rx_driver;

  typedef struct {
    int   id;
    int   slot;
    int   nbytes;        // bytes streamed: the codeword or a whole stride
    int   t;
    bit   dec;
    seq_t seq;
    int   cut_at;        // groups streamed before the stream stops, -1: all
    int   close_groups;  // groups up to the lane word of the last byte
  } sector_t;

  typedef struct {
    codec_job_t job;
    int         after_id;        // the sector whose stream must have ended first
    int         overlap_groups;  // groups of the next stream taken first, -1: none
    int         delay;           // idle cycles before the job is offered
  } job_item_t;

  localparam int STALL_GO = 16;

  virtual codec_if vif;
  codec_slot_mem mem;
  int port;
  int idle_pct;  // idle cycles between groups, percent
  int gap_max;  // idle cycles between sectors, at most
  longint flush_bound;  // cycles a flush waits for each acknowledge edge
  seq_t seq_next;
  int next_id;
  sector_t sq[$];
  job_item_t jq[$];
  bit strm_busy;
  bit job_busy;
  bit paused;
  sector_t cur;
  int cur_groups;  // groups of the current stream taken
  int stall;  // cycles the current group has waited
  int ended_id;  // last sector whose stream ended (whole or cut)
  longint groups_taken;
  longint jobs_taken;
  longint close_edge[int];  // by sector id: edge of its closing group
  longint end_edge[int];  // by sector id: edge of its last group
  longint job_edge[int];  // by sector id: edge its job was taken
  int flushes;
  longint flush_ack_max;  // longest wait for the acknowledge, cycles
  int errors;

  function new(virtual codec_if vif, codec_slot_mem mem, int port);
    this.vif = vif;
    this.mem = mem;
    this.port = port;
    idle_pct = 0;
    gap_max = 0;
    flush_bound = 2000;
    seq_next = '0;
    next_id = 0;
    strm_busy = 0;
    job_busy = 0;
    paused = 0;
    cur_groups = 0;
    stall = 0;
    ended_id = -1;
    groups_taken = 0;
    jobs_taken = 0;
    flushes = 0;
    flush_ack_max = 0;
    errors = 0;
  endfunction

  function void error(string msg);
    errors++;
    $display("ERROR: %0t: codec_rx_driver port %0d: %s", $time, port, msg);
  endfunction

  // Bytes at which the codec closes a decode sector: the codeword rounded up to
  // max(lane bytes, dq_beats) (doc/units/phy_adapter.rst, "Bounded waits").
  static function int close_bytes(int t);
    int unit;
    int cw;
    unit = (CFG.lane_bits / 8 > CFG.dq_beats) ? CFG.lane_bits / 8 : CFG.dq_beats;
    cw   = codeword_bytes(CFG, t);
    return ((cw + unit - 1) / unit) * unit;
  endfunction

  static function int groups_of(int nbytes);
    return (nbytes + int'(CFG.dq_beats) - 1) / int'(CFG.dq_beats);
  endfunction

  // Queue a sector's stream; returns its id. The seq is the port's next number.
  function int add_sector(int slot, int t, bit dec, int nbytes, int cut_at, output seq_t seq);
    sector_t s;
    s.id = next_id++;
    s.slot = slot;
    s.nbytes = nbytes;
    s.t = t;
    s.dec = dec;
    s.seq = seq_next;
    seq_next = seq_next + 1'b1;
    s.cut_at = cut_at;
    s.close_groups = dec ? groups_of(close_bytes(t)) : groups_of(nbytes);
    if (s.close_groups > groups_of(nbytes)) s.close_groups = groups_of(nbytes);
    seq = s.seq;
    sq.push_back(s);
    return s.id;
  endfunction

  function void add_job(codec_job_t job, int after_id, int overlap_groups = -1, int delay = 0);
    job_item_t j;
    j.job = job;
    j.after_id = after_id;
    j.overlap_groups = overlap_groups;
    j.delay = delay;
    jq.push_back(j);
  endfunction

  function bit idle();
    return !strm_busy && !job_busy && sq.size() == 0 && jq.size() == 0;
  endfunction

  task run();
    fork
      run_stream();
      run_jobs();
    join_none
  endtask

  local function rx_strm_t group(sector_t s, int g);
    rx_strm_t r;
    r = '0;
    for (int k = 0; k < int'(CFG.dq_beats); k++) begin
      int b;
      b = g * int'(CFG.dq_beats) + k;
      r.data[k] = (b < int'(SLOT_BYTES)) ? mem.mem[s.slot][b] : 8'h00;
    end
    r.first = (g == 0);
    r.last  = (g == groups_of(s.nbytes) - 1);
    r.dec   = s.dec;
    r.t     = $bits(r.t)'(s.t);
    r.seq   = s.seq;
    return r;
  endfunction

  local task run_stream();
    bit holding;
    int gap;
    holding = 0;
    gap = 0;
    forever begin
      vif.drive_point();
      if (!vif.rx_man[port] || !vif.rst_ni) begin
        vif.rx_man_valid[port] = 1'b0;
        holding = 0;
        continue;
      end
      if (!strm_busy && !paused && sq.size() != 0) begin
        if (gap > 0) begin
          gap--;
        end else begin
          cur = sq.pop_front();
          cur_groups = 0;
          strm_busy = 1;
          gap = (gap_max > 0) ? $urandom_range(gap_max) : 0;
        end
      end
      if (strm_busy && !holding && $urandom_range(99) >= idle_pct) holding = 1;
      vif.rx_man_valid[port] = holding;
      vif.rx_man_strm[port]  = holding ? group(cur, cur_groups) : rx_strm_t'({$urandom, $urandom});
      vif.sample_point();
      if (holding && vif.rx_strm_ready[port] !== 1'b1) stall++;
      if (holding && vif.rx_strm_ready[port] === 1'b1) begin
        holding = 0;
        stall   = 0;
        cur_groups++;
        groups_taken++;
        if (cur_groups == cur.close_groups) begin
          close_edge[cur.id] = vif.edge_no + 1;
          // End point of the decode latency: the codeword's last beat into the codec.
          mem.last_lane_rsp_edge[cur.slot] = vif.edge_no + 1;
        end
        if (cur_groups == groups_of(cur.nbytes) || cur_groups == cur.cut_at) begin
          end_edge[cur.id] = vif.edge_no + 1;
          ended_id = cur.id;
          strm_busy = 0;
        end
      end
    end
  endtask

  // The head job may go: its sector's stream has ended and, with overlap, the next stream
  // has moved far enough (or there is no next stream).
  local function bit job_may_go(job_item_t j);
    if (ended_id < j.after_id) return 0;
    if (j.overlap_groups < 0 || ended_id > j.after_id) return 1;
    if (strm_busy)
      return cur.id > j.after_id && (cur_groups >= j.overlap_groups || stall >= STALL_GO);
    return sq.size() == 0;
  endfunction

  local task run_jobs();
    job_item_t j;
    int wait_left;
    forever begin
      vif.drive_point();
      if (!vif.rx_man[port] || !vif.rst_ni) continue;
      if (!job_busy && jq.size() != 0 && job_may_go(jq[0])) begin
        j = jq.pop_front();
        job_busy = 1;
        wait_left = j.delay;
      end
      if (job_busy && wait_left > 0) begin
        wait_left--;
        vif.dec_job_valid[port] = 1'b0;
        vif.dec_job[port] = codec_job_t'({$urandom, $urandom});
        continue;
      end
      vif.dec_job_valid[port] = job_busy;
      vif.dec_job[port] = job_busy ? j.job : codec_job_t'({$urandom, $urandom});
      vif.sample_point();
      if (job_busy && vif.dec_job_ready[port] === 1'b1) begin
        job_busy = 0;
        jobs_taken++;
        job_edge[j.after_id] = vif.edge_no + 1;
      end
    end
  endtask

  // Wait (bounded) until every queued stream has ended and every queued job is taken.
  task drain(longint bound, string what);
    longint n;
    n = 0;
    while (!idle()) begin
      vif.drive_point();
      n++;
      if (n > bound) begin
        error($sformatf(
              "%s: streams or jobs not taken in %0d cycles (%0d streams, %0d jobs queued)",
              what,
              bound,
              sq.size() + int'(strm_busy),
              jq.size() + int'(job_busy)
              ));
        return;
      end
    end
  endtask

  // Wait (bounded by flush_bound) until the acknowledge is at level; returns the cycles.
  local task wait_ack(bit level, string what, string when, output longint n);
    n = 0;
    forever begin
      vif.sample_point();
      if (vif.rx_flush_ack[port] === level) return;
      n++;
      if (n > flush_bound) begin
        error($sformatf(
              "%s: rx_flush_ack_o not %b within %0d cycles %s", what, level, flush_bound, when));
        return;
      end
      vif.drive_point();
    end
  endtask

  // Flush agreed with the codec: request (level) until the acknowledge, then release; the
  // acknowledge must be low before the request, stay high while the request is high and
  // fall after the release. The port's sector numbers start again from zero.
  task flush(string what);
    longint n;
    longint n_fall;
    drain(20000, what);
    paused = 1;
    vif.drive_point();
    vif.sample_point();
    if (vif.rx_flush_ack[port] !== 1'b0)
      error($sformatf(
            "%s: rx_flush_ack_o is %b before the flush request", what, vif.rx_flush_ack[port]));
    vif.drive_point();
    vif.rx_flush[port] = 1'b1;
    wait_ack(1'b1, what, "of the flush request", n);
    if (n > flush_ack_max) flush_ack_max = n;
    repeat (2) begin
      vif.drive_point();
      vif.sample_point();
      if (vif.rx_flush_ack[port] !== 1'b1 && n <= flush_bound)
        error($sformatf("%s: rx_flush_ack_o fell while the request was high", what));
    end
    vif.drive_point();
    vif.rx_flush[port] = 1'b0;
    wait_ack(1'b0, what, "after the request fell", n_fall);
    seq_next = '0;
    flushes++;
    paused = 0;
  endtask

endclass
