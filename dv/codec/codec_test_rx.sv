// codec_test_rx: base of the tests that drive decode ports through codec_rx_driver (the
// receive stream and the job queue of a port apart, as a PHY adapter runs them). A port
// taken by take_port() leaves the bench top's streamer; the other ports keep it, so
// env.submit_dec() still serves them as background traffic. Sectors of a taken port get
// one of: their job (checked against galois), no job (the stream was cut, or the sector was
// closed and then flushed or discarded: a response for its tag is an error, and its slot
// may not be touched), or a job whose seq does not match (SEC_PAIR_ERR expected, slot
// unchanged). Tags and slots of sectors without a job are held until release_held().
virtual class codec_test_rx extends codec_test;

  typedef enum {
    JOB_NORMAL,
    JOB_NONE,
    JOB_BAD_SEQ
  } job_kind_e;

  codec_rx_driver rx[NUM_DEC_PORTS];
  int held_slots[$];
  int held_tags[$];
  bit bg_stop;
  bit bg_running;
  int bg_port_skip[int];
  longint bg_sent;

  function new(string name, codec_env env);
    super.new(name, env);
    foreach (rx[p]) rx[p] = null;
    bg_stop = 0;
    bg_running = 0;
    bg_sent = 0;
  endfunction

  task take_port(int p);
    if (rx[p] != null) return;
    if (!env.dec_drv[p].idle()) $fatal(1, "%s: port %0d taken with jobs queued", name, p);
    env.dec_drv[p].manual = 1;
    env.vif.rx_man[p] = 1'b1;
    rx[p] = new(env.vif, env.mem, p);
    rx[p].run();
  endtask

  // Queue one sector of vector v on taken port p. nbytes: bytes streamed (0: the
  // codeword; up to SLOT_BYTES, a stride with its tail, the slot's bytes past the codeword
  // being random). cut_at: groups streamed before the stream stops (-1: all). Returns the
  // sector's id and tag.
  task sector(int p, codec_vec v, job_kind_e kind, output int id, output int tag,
              input int nbytes = 0, input int cut_at = -1, input int overlap_groups = -1,
              input int delay = 0);
    int slot;
    codec_job_t job;
    seq_t seq;
    env.alloc(slot, tag);
    env.mem.load(slot, v.cw);
    if (nbytes <= 0) nbytes = v.cw_bytes;
    id = rx[p].add_sector(slot, v.t, 1'b1, nbytes, cut_at, seq);
    job = env.make_job(CODEC_DEC, slot, tag, v.t);
    job.zero_count = 16'(v.count_zeros());
    job.seq = seq;
    case (kind)
      JOB_NORMAL: begin
        env.sb.expect_job(v, job);
        rx[p].add_job(job, id, overlap_groups, delay);
      end
      JOB_BAD_SEQ: begin
        codec_vec w;
        w = new v;
        w.exp_status = SEC_PAIR_ERR;
        job.seq = seq + RX_SEQ_BITS'(37);
        env.sb.expect_job(w, job);
        rx[p].add_job(job, id, overlap_groups, delay);
      end
      default: begin
        // No job: the design may never touch the slot, and the tag must see no response.
        env.mem.owned[slot] = 0;
        held_slots.push_back(slot);
        held_tags.push_back(tag);
      end
    endcase
  endtask

  // A discard job for sector id (its seq) of port p, offered after that sector's stream.
  function void discard(int p, int id, seq_t seq, int tag, int slot, int overlap_groups = -1,
                        int delay = 0);
    codec_job_t job;
    job = env.make_job(CODEC_DISCARD, slot, tag, CFG.t_min);
    job.seq = seq;
    rx[p].add_job(job, id, overlap_groups, delay);
  endfunction

  function void release_held();
    while (held_slots.size() != 0) env.free_slots.push_back(held_slots.pop_front());
    while (held_tags.size() != 0) env.free_tags.push_back(held_tags.pop_front());
  endfunction

  // Wait until every taken port has streamed and handed over everything queued, and every
  // job has its response checked.
  task drain_all(string what);
    foreach (rx[p]) if (rx[p] != null) rx[p].drain(200000, what);
    env.wait_idle(what);
  endtask

  // Background traffic on the ports not taken: decode vectors from pool in turn, through
  // the bench top's streamer, until bg_stop.
  task background(codec_vec pool[$]);
    bg_stop = 0;
    bg_running = 1;
    fork
      begin
        int i;
        i = 0;
        while (!bg_stop && pool.size() != 0) begin
          bit sent;
          sent = 0;
          for (int p = 0; p < int'(NUM_DEC_PORTS) && !bg_stop; p++) begin
            if (rx[p] != null) continue;
            // Keep a few jobs queued per port, not the whole pool.
            while (!env.dec_drv[p].idle() && !bg_stop) env.vif.drive_point();
            if (bg_stop) break;
            env.submit_dec(pool[i%pool.size()], p);
            bg_sent++;
            sent = 1;
            i++;
          end
          if (!sent) env.vif.drive_point();
        end
        bg_running = 0;
      end
    join_none
  endtask

  task stop_background();
    bg_stop = 1;
    while (bg_running) env.vif.drive_point();
  endtask

  // Wait (bounded) until the job of tag has its response.
  task wait_response(int tag, string what);
    longint n;
    n = 0;
    while (env.sb.pend.exists(
        tag
    )) begin
      env.vif.drive_point();
      n++;
      if (n > env.hang_cycles) begin
        env.sb.error($sformatf("%s: no response for tag %0d in %0d cycles", what, tag, n));
        return;
      end
    end
  endtask

  function int rx_errors();
    int n;
    n = 0;
    foreach (rx[p]) if (rx[p] != null) n += rx[p].errors;
    return n;
  endfunction

  // The driver's own errors count as the test's.
  function void final_errors();
    int n;
    n = rx_errors();
    if (n != 0) env.sb.error($sformatf("%s: %0d receive-port driver errors", name, n));
  endfunction

  // Take port vp as the victim of a test (idle groups and gaps in its stream) and start
  // background traffic from pool on the other ports.
  task start_victim(int vp, codec_vec pool[$], int gap_max);
    take_port(vp);
    rx[vp].idle_pct = 10;
    rx[vp].gap_max  = gap_max;
    background(pool);
  endtask

  // The errored vectors at t (at least need of them, else the test fails).
  function bit errored_at(int t, int need, ref codec_vec q[$]);
    q.delete();
    select_errored(q, t);
    require(q.size() >= need, $sformatf("fewer than %0d errored vectors at t=%0d", need, t));
    return q.size() >= need;
  endfunction

  // Vectors at t whose expected status is CLEAN or CORRECTED with at least one error, so
  // that a sector decoded with another sector's records shows wrong data.
  function void select_errored(ref codec_vec out[$], input int t);
    codec_vec all[$];
    select("", all, t);
    foreach (all[i]) begin
      if (all[i].exp_status == SEC_CORRECTED && all[i].nerr > 0) out.push_back(all[i]);
    end
  endfunction

endclass
