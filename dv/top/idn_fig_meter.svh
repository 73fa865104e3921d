// idn_fig_meter: the counters of the throughput figures, taken only at the block's ports
// (the AXI master port and the PHY transmit interfaces), never from the design's state.
// Time is the environment's core-cycle count (the count the firmware's post times use). Records:
// - every write response (B) of a burst into the data region, with the bytes its W beats
//   strobed, counted when the response is taken (OKAY only);
// - every read beat (R) of a burst from the data region, counted when the block takes it,
//   with the bytes of the beat that lie at or after the burst's address;
// - every completion entry: its tag is byte 0 of the 16-byte entry in the W beats to the
//   completion ring, the command is the one the test registered for that tag when the
//   entry's beat is taken, and the completion time is the write response of that burst;
// - the write transactions outstanding at the port (every write ID, data and completion
//   bursts alike): one from its AW handshake to its B handshake, a B taken before an AW
//   of the same edge; the peak, and each change with its cycle for the average over a
//   window (wr_out_avg);
// - per channel, the DQ beats of every entry the block pushes to the PHY (command or
//   address: one beat; data: each WE or RE beat), split into page-data beats and the
//   beats of status and feature bytes (after a 70h, 78h, EEh, EFh, D4h, D5h, 90h or ECh
//   command to that die), and the confirm commands seen (30h, 31h, 32h, 3Fh, 10h, 11h,
//   15h). A window (arm_dq_window) counts the beats of a fixed number of cycles from the
//   cycle at which every die has a completion.
// Entries are counted when pushed at the interface; the PHY plays them in order from a
// FIFO of phy_tx_credits entries, so a window of pushes is the window of played entries
// shifted by at most that FIFO's depth.
`ifndef IDN_FIG_METER_SVH
`define IDN_FIG_METER_SVH
class idn_fig_meter;
  localparam longint unsigned CPL_LO = 64'h0000_2000_0000;  // idn_fw_driver's completion ring
  localparam longint unsigned DATA_LO = 64'h0000_4000_0000;  // and its host data buffers

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    int unsigned     bytes;
    bit              cpl;
  } wburst_t;

  idn_env env;
  longint unsigned cycle;

  // Writes: data bursts at their B; completions at their B.
  longint unsigned wr_at[$];
  int unsigned wr_bytes[$];
  idn_cmd cpl_cmd[$];
  longint unsigned cpl_at[$];
  idn_cmd by_tag[int unsigned];
  int unsigned ent_id[$];  // completion entries written, waiting for their burst's B
  idn_cmd ent_cmd[$];
  int unsigned die_cpls[NUM_DIES];
  longint unsigned all_dies_at;  // first cycle at which every die has a completion (0: not yet)
  int unsigned unknown_tags;
  // Writes outstanding (AW handshake to B handshake) and the cycles at which the count changed.
  int unsigned wr_out;
  int unsigned wr_out_peak;
  longint unsigned wr_out_at[$];
  int unsigned wr_out_val[$];
  // Reads: data beats at their R.
  longint unsigned rd_at[$];
  int unsigned rd_bytes[$];
  longint unsigned rd_addr[int unsigned];
  int unsigned rd_beat[int unsigned];

  // PHY: beats per channel over the whole run and in the window.
  longint unsigned dq_beats[NUM_CH];
  longint unsigned dq_data_beats[NUM_CH];
  longint unsigned win_beats[NUM_CH];
  longint unsigned win_data_beats[NUM_CH];
  longint unsigned win_cycles;
  longint unsigned win_start;
  int unsigned win_len;
  bit win_armed;
  bit win_done;
  longint unsigned confirms[byte unsigned];
  byte unsigned last_cmd[NUM_CH][DIES_PER_CH];

  wburst_t wq[$];
  axi_w_t wpend[$];
  wburst_t wdone[int unsigned];

  function new(idn_env env_i);
    env = env_i;
    for (int unsigned c = 0; c < NUM_CH; c++)
      for (int unsigned d = 0; d < DIES_PER_CH; d++) last_cmd[c][d] = 8'h00;
  endfunction

  // The test registers each command it posts, after post() has given it its tag.
  function void track(idn_cmd c);
    by_tag[c.tag] = c;
  endfunction

  // Count the DQ beats of win_len_i cycles from the cycle every die has a completion.
  function void arm_dq_window(int unsigned win_len_i);
    win_len   = win_len_i;
    win_armed = 1;
  endfunction

  task start();
    fork
      run_core();
      run_host();
    join_none
  endtask

  // ---------------------------------------------------------------------------------------
  // Core clock: the cycle count and the PHY transmit entries, sampled just after the
  // falling edge (the entry the next rising edge pushes).
  // ---------------------------------------------------------------------------------------
  task run_core();
    forever begin
      @(negedge env.cr_vif.clk);
      #1;
      cycle = env.cycle;
      if (win_armed && !win_done && all_dies_at != 0 && win_start == 0) win_start = cycle;
      if (win_start != 0 && !win_done) begin
        win_cycles++;
        if (win_cycles == win_len) win_done = 1;
      end
      foreach (env.phy_vif[c]) begin
        if (env.phy_vif[c].rst_n === 1'b1 && env.phy_vif[c].tx_valid === 1'b1)
          phy_entry(c, env.phy_vif[c].tx);
      end
    end
  endtask

  function void phy_entry(int unsigned c, phy_tx_t e);
    int unsigned d;
    int unsigned beats;
    bit status;
    d = 0;
    for (int unsigned i = 0; i < DIES_PER_CH; i++) if (!e.ce_n[i]) d = i;
    if (e.cle || e.ale) begin
      beats = (e.we[0] === 1'b1) ? 1 : 0;
      if (e.cle && e.we[0]) begin
        last_cmd[c][d] = e.dq[0];
        case (e.dq[0])
          8'h30, 8'h31, 8'h32, 8'h3F, 8'h10, 8'h11, 8'h15: begin
            if (confirms.exists(e.dq[0])) confirms[e.dq[0]]++;
            else confirms[e.dq[0]] = 1;
          end
          default: ;
        endcase
      end
      status = 1;
    end else begin
      beats = $countones(e.we) + $countones(e.re);
      case (last_cmd[c][d])
        8'h70, 8'h78, 8'hEE, 8'hEF, 8'hD4, 8'hD5, 8'h90, 8'hEC: status = 1;
        default: status = 0;
      endcase
    end
    dq_beats[c] += beats;
    if (!status) dq_data_beats[c] += beats;
    if (win_start != 0 && !win_done) begin
      win_beats[c] += beats;
      if (!status) win_data_beats[c] += beats;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Host clock: AXI handshakes, sampled just after the falling edge (those the next rising
  // edge completes), as the memory model samples them.
  // ---------------------------------------------------------------------------------------
  task run_host();
    forever begin
      @(negedge env.axi_vif.clk);
      #1;
      cycle = env.cycle;
      if (env.axi_vif.rst_n !== 1'b1) begin
        wq.delete();
        wpend.delete();
        ent_id.delete();
        ent_cmd.delete();
        wdone.delete();
        rd_addr.delete();
        rd_beat.delete();
        if (wr_out != 0) wr_out_step(0);
        continue;
      end
      axi_sample(env.axi_vif.req, env.axi_vif.rsp);
    end
  endtask

  function void axi_sample(axi_req_t req, axi_rsp_t rsp);
    // The count after this edge: a B leaves before an AW of the same edge enters.
    if (rsp.b_valid && req.b_ready) begin
      if (wr_out == 0) idn_dv_log::error("fig_meter: write response with no write outstanding");
      else wr_out_step(wr_out - 1);
    end
    if (req.aw_valid && rsp.aw_ready) wr_out_step(wr_out + 1);
    if (req.ar_valid && rsp.ar_ready) begin
      rd_addr[req.ar.id] = req.ar.addr;
      rd_beat[req.ar.id] = 0;
    end
    if (rsp.r_valid && req.r_ready && rd_addr.exists(rsp.r.id)) begin
      longint unsigned a;
      int unsigned n;
      a = rd_addr[rsp.r.id];
      if (a >= DATA_LO) begin
        n = (rd_beat[rsp.r.id] == 0) ? BUS_BYTES - int'(a % BUS_BYTES) : BUS_BYTES;
        rd_at.push_back(cycle);
        rd_bytes.push_back(n);
      end
      rd_beat[rsp.r.id]++;
      if (rsp.r.last) begin
        rd_addr.delete(rsp.r.id);
        rd_beat.delete(rsp.r.id);
      end
    end
    if (req.aw_valid && rsp.aw_ready) begin
      wburst_t b;
      b.id = req.aw.id;
      b.addr = req.aw.addr;
      b.len = req.aw.len;
      b.beat = 0;
      b.bytes = 0;
      b.cpl = req.aw.addr >= CPL_LO && req.aw.addr < DATA_LO;
      wq.push_back(b);
      w_drain();
    end
    if (req.w_valid && rsp.w_ready) w_beat(req.w);
    if (rsp.b_valid && req.b_ready && wdone.exists(rsp.b.id)) begin
      wburst_t b;
      b = wdone[rsp.b.id];
      wdone.delete(rsp.b.id);
      if (b.cpl) begin
        completions(b.id);
      end else if (b.addr >= DATA_LO && rsp.b.resp == AXI_RESP_OKAY) begin
        wr_at.push_back(cycle);
        wr_bytes.push_back(b.bytes);
      end
    end
  endfunction

  function void wr_out_step(int unsigned n);
    wr_out = n;
    if (n > wr_out_peak) wr_out_peak = n;
    wr_out_at.push_back(cycle);
    wr_out_val.push_back(n);
  endfunction

  // W beats go to the oldest burst whose data is incomplete, in AW order; beats that
  // arrive before their burst's address wait for it.
  function void w_beat(axi_w_t w);
    wpend.push_back(w);
    w_drain();
  endfunction

  function void w_drain();
    while (wpend.size() != 0 && wq.size() != 0) begin
      axi_w_t w;
      longint unsigned base;
      w = wpend.pop_front();
      base = (wq[0].addr & ~longint'(BUS_BYTES - 1)) + wq[0].beat * BUS_BYTES;
      wq[0].bytes += $countones(w.strb);
      if (wq[0].cpl) begin
        for (int unsigned j = 0; j < BUS_BYTES; j++)
        if (w.strb[j] && ((base + j) % CPL_BYTES) == 0) entry(wq[0].id, int'(w.data[8*j+:8]));
      end
      if (wq[0].beat == wq[0].len) begin
        wdone[wq[0].id] = wq[0];
        void'(wq.pop_front());
      end else begin
        wq[0].beat++;
      end
    end
  endfunction

  // A completion entry in the W beats: its command is the one holding the tag now (the
  // firmware may reap the entry, free the tag and post it again before the burst's B).
  function void entry(int unsigned id, int tag);
    if (!by_tag.exists(tag)) begin
      unknown_tags++;
      idn_dv_log::error($sformatf(
                        "fig_meter: completion entry with tag %0d of no posted command", tag));
      return;
    end
    ent_id.push_back(id);
    ent_cmd.push_back(by_tag[tag]);
    by_tag.delete(tag);
  endfunction

  // The B of a completion burst: its entries complete now.
  function void completions(int unsigned id);
    for (int i = 0; i < ent_id.size(); i++) begin
      idn_cmd c;
      if (ent_id[i] != id) continue;
      c = ent_cmd[i];
      ent_id.delete(i);
      ent_cmd.delete(i);
      i--;
      cpl_cmd.push_back(c);
      cpl_at.push_back(cycle);
      if (c.die < NUM_DIES) begin
        die_cpls[c.die]++;
        if (all_dies_at == 0) begin
          bit all;
          all = 1;
          foreach (die_cpls[d]) if (die_cpls[d] == 0) all = 0;
          if (all) all_dies_at = cycle;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Windows and sums for the tests.
  // ---------------------------------------------------------------------------------------
  // The steady window of a workload: from the cycle at which every die has completed its
  // first command to the cycle at which the first die completes its last (per die, the
  // command counts the test posted, dies with none left out).
  function void steady_window(int unsigned per_die[NUM_DIES], output longint unsigned open_at,
                              output longint unsigned close_at);
    longint unsigned first[NUM_DIES];
    longint unsigned last[NUM_DIES];
    int unsigned seen[NUM_DIES];
    open_at  = 0;
    close_at = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (seen[d]) seen[d] = 0;
    foreach (cpl_cmd[i]) begin
      int unsigned d;
      d = cpl_cmd[i].die;
      if (seen[d] == 0) first[d] = cpl_at[i];
      seen[d]++;
      if (seen[d] == per_die[d]) last[d] = cpl_at[i];
    end
    foreach (seen[d]) begin
      if (per_die[d] == 0) continue;
      if (seen[d] != per_die[d]) begin
        idn_dv_log::error(
            $sformatf(
            "fig_meter: die %0d: %0d of %0d completions seen on AXI", d, seen[d], per_die[d]));
        continue;
      end
      if (first[d] > open_at) open_at = first[d];
      if (last[d] < close_at) close_at = last[d];
    end
  endfunction

  // The rings kept fed: at every completion in [lo, hi), the die of the completed command
  // still has a command in the block (posted before, completed after). An error if not.
  function void check_fed(longint unsigned lo, longint unsigned hi);
    int unsigned starved;
    starved = 0;
    foreach (cpl_at[i]) begin
      bit fed;
      if (cpl_at[i] < lo || cpl_at[i] >= hi) continue;
      fed = 0;
      foreach (cpl_at[j]) begin
        if (cpl_cmd[j].die == cpl_cmd[i].die && cpl_cmd[j].posted_cycle <= cpl_at[i] &&
            cpl_at[j] > cpl_at[i])
          fed = 1;
      end
      if (!fed) starved++;
    end
    if (starved != 0)
      idn_dv_log::error(
          $sformatf(
          "fig_meter: %0d completions in the window left their die without a command", starved));
  endfunction

  // Time average of the writes outstanding over the core cycles [lo, hi): the count is a
  // step function of the recorded changes (zero before the first).
  function real wr_out_avg(longint unsigned lo, longint unsigned hi);
    real area;
    int unsigned n;
    longint unsigned at;
    if (hi <= lo) return 0.0;
    area = 0.0;
    n = 0;
    at = lo;
    foreach (wr_out_at[i]) begin
      if (wr_out_at[i] >= hi) break;
      if (wr_out_at[i] > at) begin
        area += real'(n) * real'(wr_out_at[i] - at);
        at = wr_out_at[i];
      end
      n = wr_out_val[i];
    end
    area += real'(n) * real'(hi - at);
    return area / real'(hi - lo);
  endfunction

  // Bytes of the data write responses in (lo, hi].
  function longint unsigned write_bytes(longint unsigned lo, longint unsigned hi);
    longint unsigned n;
    n = 0;
    foreach (wr_at[i]) if (wr_at[i] > lo && wr_at[i] <= hi) n += wr_bytes[i];
    return n;
  endfunction

  // Bytes of the data read beats in (lo, hi].
  function longint unsigned read_bytes(longint unsigned lo, longint unsigned hi);
    longint unsigned n;
    n = 0;
    foreach (rd_at[i]) if (rd_at[i] > lo && rd_at[i] <= hi) n += rd_bytes[i];
    return n;
  endfunction

  // Data bytes (sectors of the commands) of the completions in (lo, hi].
  function longint unsigned completed_bytes(longint unsigned lo, longint unsigned hi);
    longint unsigned n;
    n = 0;
    foreach (cpl_at[i])
    if (cpl_at[i] > lo && cpl_at[i] <= hi) n += cpl_cmd[i].sectors() * SECTOR_BYTES;
    return n;
  endfunction

  function longint unsigned last_completion();
    longint unsigned m;
    m = 0;
    foreach (cpl_at[i]) if (cpl_at[i] > m) m = cpl_at[i];
    return m;
  endfunction

  function longint unsigned confirm_count(byte unsigned op);
    return confirms.exists(op) ? confirms[op] : 0;
  endfunction

  function longint unsigned all_data_beats();
    longint unsigned n;
    n = 0;
    foreach (dq_data_beats[c]) n += dq_data_beats[c];
    return n;
  endfunction

  // Ceiling of the sector data the DQ buses of every channel move per core cycle at
  // capability t: BEATS bytes per cycle per channel, of which each sector's pitch on the
  // packed page carries its sector_bytes of data (command and address cycles not counted,
  // so the real rate is below it).
  static function real dq_data_ceiling(int unsigned t);
    return real'(BEATS * NUM_CH) * real'(SECTOR_BYTES) / real'(pitch(t));
  endfunction

  // A data phase moves the pitch of each of its sectors and nothing else: the page-data DQ
  // beats per sector measured at the PHY interface must be the pitch at t.
  static function void check_pitch(string fname, real beats_per_sector, int unsigned t);
    real d;
    d = beats_per_sector - real'(pitch(t));
    if (d > 0.5 || d < -0.5)
      idn_dv_log::error($sformatf(
                        {
                          "fig_meter: %s: %0.2f page-data bytes per sector on the DQ buses, ",
                          "the pitch at t = %0d is %0d"
                        },
                        fname,
                        beats_per_sector,
                        t,
                        pitch(
                            t
                        )
                        ));
  endfunction

  // A figure above the physical ceiling of its path is a measurement bug: the test fails.
  static function void check_ceiling(string fname, real value, real ceiling, string path);
    idn_dv_log::info($sformatf(
                     "fig_meter: %s %0.2f, ceiling %0.2f (%s)", fname, value, ceiling, path));
    if (value > ceiling)
      idn_dv_log::error(
          $sformatf("fig_meter: %s %0.2f above the ceiling %0.2f of %s", fname, value, ceiling, path
          ));
  endfunction
endclass
`endif
