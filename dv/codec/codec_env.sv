// codec_env: builds and starts the bench components around one idn_codec: the slot
// memory, one buffer-port model per lane plus the correction port, a job driver per decode
// input and one for the encode input, the response monitor and the scoreboard. Hands out
// free slots and tags, turns vectors into jobs, waits for the design to drain (with a
// no-progress watchdog) and applies a reset under traffic.
class codec_env;

  virtual codec_if vif;
  codec_slot_mem mem;
  codec_buf_port bufp[NUM_BUF_PORTS];
  codec_job_driver dec_drv[NUM_DEC_PORTS];
  codec_job_driver enc_drv;
  codec_rsp_monitor mon;
  codec_scoreboard sb;
  int free_slots[$];
  int free_tags[$];
  int erased_thresh;
  longint hang_cycles;  // no response for this long with work pending: hung
  int next_port;
  // Receive-stream handshakes, counted by the bench top: groups taken by the codec, streams
  // ended (their last group taken), and per port whether a stream is between its first and
  // last group.
  longint rx_groups;
  longint rx_streams_done;
  bit rx_mid[NUM_DEC_PORTS];

  function new(virtual codec_if vif);
    this.vif = vif;
    mem = new();
    foreach (bufp[p]) bufp[p] = new(vif, mem, p);
    foreach (dec_drv[p]) dec_drv[p] = new(vif, 1'b0, p);
    enc_drv = new(vif, 1'b1, 0);
    mon = new(vif);
    sb = new(vif, mem, mon.out);
    for (int s = 0; s < int'(NUM_SLOTS); s++) free_slots.push_back(s);
    for (int t = 0; t < int'(NUM_TAGS); t++) free_tags.push_back(t);
    erased_thresh = 0;
    hang_cycles = 20000;
    next_port = 0;
    rx_groups = 0;
    rx_streams_done = 0;
    foreach (rx_mid[p]) rx_mid[p] = 0;
  endfunction

  task start();
    foreach (bufp[p]) begin
      automatic int pp = p;
      fork
        bufp[pp].run();
      join_none
    end
    foreach (dec_drv[p]) begin
      automatic int pp = p;
      fork
        dec_drv[pp].run();
      join_none
    end
    fork
      enc_drv.run();
      mon.run();
      sb.run();
    join_none
  endtask

  function void set_erased_thresh(int thresh);
    erased_thresh = thresh;
    vif.regs.erased_thresh = 16'(thresh);
  endfunction

  // Knobs: buffer ready and latency, response backpressure, job gaps.
  function void set_traffic(int buf_ready_pct, int lat_min, int lat_max, int rsp_ready_pct,
                            int job_idle_pct);
    foreach (bufp[p]) begin
      bufp[p].ready_pct = buf_ready_pct;
      bufp[p].lat_min   = lat_min;
      bufp[p].lat_max   = lat_max;
    end
    mon.ready_pct = rsp_ready_pct;
    foreach (dec_drv[p]) dec_drv[p].idle_pct = job_idle_pct;
    enc_drv.idle_pct = job_idle_pct;
  endfunction

  local function void collect_released();
    while (sb.released_slots.size() != 0) begin
      int s;
      s = sb.released_slots.pop_front();
      mem.owned[s] = 0;
      free_slots.push_back(s);
    end
    while (sb.released_tags.size() != 0) free_tags.push_back(sb.released_tags.pop_front());
  endfunction

  task alloc(output int slot, output int tag);
    longint waited;
    waited = 0;
    collect_released();
    while (free_slots.size() == 0 || free_tags.size() == 0) begin
      vif.drive_point();
      collect_released();
      waited++;
      if (waited > hang_cycles)
        $fatal(1, "codec_env: no slot or tag freed in %0d cycles", hang_cycles);
    end
    begin
      int i;
      i = $urandom_range(free_slots.size() - 1);
      slot = free_slots[i];
      free_slots.delete(i);
      i   = $urandom_range(free_tags.size() - 1);
      tag = free_tags[i];
      free_tags.delete(i);
    end
    mem.owned[slot] = 1;
  endtask

  function codec_job_t make_job(codec_mode_e mode, int slot, int tag, int t);
    codec_job_t job;
    job = '0;
    job.mode = mode;
    job.tag = $bits(job.tag)'(tag);
    job.slot = $bits(job.slot)'(slot);
    job.sector = $bits(job.sector)'($urandom_range(SECTOR_IDS - 1));
    job.t = $bits(job.t)'(t);
    job.meta = {$urandom, $urandom, $urandom};
    return job;
  endfunction

  // Decode job: the received codeword in a free slot, zero_count from its bytes.
  task submit_dec(codec_vec v, int port = -1);
    int slot;
    int tag;
    codec_job_t job;
    alloc(slot, tag);
    mem.load(slot, v.cw);
    job = make_job(CODEC_DEC, slot, tag, v.t);
    job.zero_count = 16'(v.count_zeros());
    sb.expect_job(v, job);
    if (port < 0) begin
      port = next_port;
      next_port = (next_port + 1) % NUM_DEC_PORTS;
    end
    dec_drv[port].push(job);
  endtask

  // Encode job: data bytes in the slot, random bytes in the rest (overwritten by the
  // encoder up to the codeword end), metadata in the job.
  task submit_enc(codec_vec v);
    int slot;
    int tag;
    bytes_t data;
    codec_job_t job;
    alloc(slot, tag);
    data = new[SECTOR_BYTES];
    foreach (data[i]) data[i] = v.cw[i];
    mem.load(slot, data);
    job = make_job(CODEC_ENC, slot, tag, v.t);
    job.meta = v.meta_field();
    sb.expect_job(v, job);
    enc_drv.push(job);
  endtask

  // Raw job on a decode input: no coding, the slot must stay as it is.
  task submit_raw(int port = -1);
    int slot;
    int tag;
    bytes_t none;
    codec_job_t job;
    alloc(slot, tag);
    none = new[0];
    mem.load(slot, none);
    job = make_job(CODEC_RAW, slot, tag, CFG.t_min);
    sb.expect_job(null, job);
    if (port < 0) port = $urandom_range(NUM_DEC_PORTS - 1);
    dec_drv[port].push(job);
  endtask

  function bit drivers_idle();
    foreach (dec_drv[p]) if (!dec_drv[p].idle()) return 0;
    return enc_drv.idle();
  endfunction

  // Wait until every job has its response checked. A stretch of hang_cycles without a
  // response while work is pending is a hang and fails the test.
  task wait_idle(string what);
    longint last_count;
    longint still;
    last_count = mon.count;
    still = 0;
    while (!(drivers_idle() && sb.outstanding() == 0)) begin
      vif.drive_point();
      if (mon.count != last_count) begin
        last_count = mon.count;
        still = 0;
      end else begin
        still++;
      end
      if (still > hang_cycles) begin
        $fatal(1, "codec_env: %s: no response for %0d cycles with %0d jobs outstanding (hang)",
               what, hang_cycles, sb.outstanding());
      end
    end
    collect_released();
  endtask

  // Reset under traffic: everything in flight is forgotten on both sides.
  task apply_reset(int cycles);
    vif.drive_point();
    vif.sample_point();
    vif.rst_ni = 1'b0;
    sb.drop_all();
    foreach (dec_drv[p]) dec_drv[p].flush();
    enc_drv.flush();
    repeat (cycles) vif.drive_point();
    collect_released();
    vif.rst_ni = 1'b1;
  endtask

  // Ports whose receive stream is between its first and last group.
  function int rx_streams_mid();
    int n;
    n = 0;
    foreach (rx_mid[p]) n += int'(rx_mid[p]);
    return n;
  endfunction

  function void print_summary_line(int t);
    $display("galois: %s t=%0d %0d/%0d match", CFG_NAME, t, sb.matched[t], sb.total[t]);
  endfunction

endclass
