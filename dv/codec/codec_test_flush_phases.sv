// codec_test_flush_phases: a receive-stream flush of one channel (rx_flush_i level until
// rx_flush_ack_o, the flush agreed with the codec) landing in each phase of a decode
// sector: its header (one group), its body (half the codeword), its stride tail (past the
// lane word of the codeword's last byte, before the stride's last group), after its last
// group but before its job (the sector closed, no job ever comes), and after its job was
// taken (the job completes normally). Each phase runs at every t of the vector files and on
// two ports in turn. Before the cut sector the port streams a sector whose job overlaps the
// cut stream; after the flush it streams two more from seq zero. Every sector with a job
// is checked against galois (errored vectors, so a sector corrected with another sector's
// records shows), the cut and closed sectors must get no response and no buffer access,
// and the other channels run decode traffic through the bench top's streamer throughout.
class codec_test_flush_phases extends codec_test_rx;

  localparam int NUM_PHASES = 5;
  localparam string PHASE_NAME[NUM_PHASES] = '{"header", "body", "tail", "closed", "after_job"};

  function new(codec_env env);
    super.new("flush_phases", env);
  endfunction

  local function codec_vec pick(codec_vec q[$]);
    return q[$urandom_range(q.size()-1)];
  endfunction

  virtual task run();
    codec_vec bg_pool[$];
    int ports[$];
    int runs[NUM_PHASES];
    load_vectors();
    env.set_traffic(90, 2, 6, 90, 10);
    select("", bg_pool);
    for (int i = bg_pool.size() - 1; i >= 0; i--) if (bg_pool[i].beyond_t()) bg_pool.delete(i);
    shuffle(bg_pool);
    ports.push_back(0);
    if (NUM_DEC_PORTS > 1) ports.push_back(int'(NUM_DEC_PORTS) - 1);
    foreach (runs[i]) runs[i] = 0;
    foreach (ports[pi]) begin
      int vp;
      vp = ports[pi];
      start_victim(vp, bg_pool, 3);
      foreach (t_list[ti]) begin
        codec_vec q[$];
        int t;
        t = t_list[ti];
        if (!errored_at(t, 4, q)) continue;
        for (int ph = 0; ph < NUM_PHASES; ph++) begin
          int id;
          int tag;
          int id_v;
          int tag_v;
          int stride;
          int cut;
          int ngrp;
          int cgrp;
          codec_vec v;
          string what;
          what = $sformatf("port %0d t=%0d phase %s", vp, t, PHASE_NAME[ph]);
          v = pick(q);
          // A sector whose job is offered while the next stream runs.
          sector(vp, pick(q), JOB_NORMAL, id, tag, int'(SLOT_BYTES), -1, 6);
          stride = (ph == 2 || ph == 3) ? int'(SLOT_BYTES) : v.cw_bytes;
          ngrp   = codec_rx_driver::groups_of(stride);
          cgrp   = codec_rx_driver::groups_of(codec_rx_driver::close_bytes(t));
          case (ph)
            0: cut = 1;
            1: cut = cgrp / 2;
            2: cut = cgrp + (ngrp - cgrp) / 2;
            default: cut = -1;
          endcase
          if (ph == 2 && !(cut > cgrp && cut < ngrp)) begin
            env.sb.error($sformatf(
                         "%s: no stride tail to cut (%0d groups, closed at %0d)", what, ngrp, cgrp
                         ));
            continue;
          end
          sector(vp, v, (ph == 4) ? JOB_NORMAL : JOB_NONE, id_v, tag_v, stride, cut);
          rx[vp].flush(what);
          // After the flush the port numbers its sectors from zero again.
          sector(vp, pick(q), JOB_NORMAL, id, tag, int'(SLOT_BYTES), -1, 4);
          sector(vp, pick(q), JOB_NORMAL, id, tag, 0, -1, -1, 2);
          rx[vp].drain(200000, what);
          wait_response(tag, what);
          // A port that stopped taking its streams or jobs stays stopped: end the test.
          if (rx_errors() != 0) begin
            final_errors();
            $display("flush_phases: %s: %s: the port stopped, test ended", CFG_NAME, what);
            return;
          end
          runs[ph]++;
          $display("flush_phases: %0t: %s: flushed, %0d jobs checked so far", $time, what,
                   env.sb.done.size());
        end
      end
      stop_background();
      drain_all(name);
      release_held();
      $display(
          "flush_phases: %s port %0d: %0d flushes, longest wait for the acknowledge %0d cycles",
          CFG_NAME, vp, rx[vp].flushes, rx[vp].flush_ack_max);
    end
    foreach (runs[ph])
      $display("flush_phases: %s phase %s: %0d flushes", CFG_NAME, PHASE_NAME[ph], runs[ph]);
    $display("flush_phases: %s %0d jobs checked, %0d background sectors", CFG_NAME,
             env.sb.done.size(), bg_sent);
    foreach (runs[ph])
      require(runs[ph] == t_list.size() * ports.size(), $sformatf(
              "phase %s ran %0d times", PHASE_NAME[ph], runs[ph]));
    require(bg_sent > 0 || NUM_DEC_PORTS == 1, "no background traffic on the other channels");
    final_errors();
  endtask

endclass
