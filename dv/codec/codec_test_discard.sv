// codec_test_discard: a decode sector closed by the codec (its whole stream taken) whose
// job never comes gets a CODEC_DISCARD job with its seq (the adapter's answer to a
// data-out cut after the sector's last group): no response may come for it, and the
// sectors after it on the channel must pair with their own records. Per t and on every
// port in turn: a sector with its job, the discarded sector, then three sectors with their
// jobs; the discard is offered once before the next stream starts and once overlapping it,
// and the sector before it has its job overlap the discarded stream. Every sector with a
// job is an errored vector checked against galois, so a sector paired with the discarded
// sector's records shows. The other channels run decode traffic throughout.
class codec_test_discard extends codec_test_rx;

  function new(codec_env env);
    super.new("discard", env);
  endfunction

  virtual task run();
    codec_vec bg_pool[$];
    int discards;
    load_vectors();
    env.set_traffic(90, 2, 6, 90, 10);
    select("t_", bg_pool);
    shuffle(bg_pool);
    discards = 0;
    for (int vp = 0; vp < int'(NUM_DEC_PORTS); vp += (NUM_DEC_PORTS > 2) ? 3 : 1) begin
      start_victim(vp, bg_pool, 2);
      foreach (t_list[ti]) begin
        codec_vec q[$];
        int t;
        t = t_list[ti];
        if (!errored_at(t, 2, q)) continue;
        for (int k = 0; k < 2; k++) begin
          int id;
          int tag;
          int id_x;
          int tag_x;
          int slot_x;
          string what;
          seq_t seq_x;
          what = $sformatf("port %0d t=%0d discard %0d", vp, t, k);
          sector(vp, q[$urandom_range(q.size()-1)], JOB_NORMAL, id, tag, int'(SLOT_BYTES), -1, 5);
          seq_x = rx[vp].seq_next;
          sector(vp, q[$urandom_range(q.size()-1)], JOB_NONE, id_x, tag_x,
                 (k == 0) ? 0 : int'(SLOT_BYTES));
          slot_x = held_slots[$];
          // k = 0: the discard before the next stream; k = 1: overlapping it.
          if (k == 0) begin
            discard(vp, id_x, seq_x, tag_x, slot_x);
            rx[vp].drain(200000, what);
          end else begin
            discard(vp, id_x, seq_x, tag_x, slot_x, 8);
          end
          discards++;
          for (int j = 0; j < 3; j++)
          sector(vp, q[$urandom_range(q.size()-1)], JOB_NORMAL, id, tag,
                 (j == 1) ? 0 : int'(SLOT_BYTES), -1, (j == 2) ? -1 : 3);
          rx[vp].drain(200000, what);
          wait_response(tag, what);
          if (rx_errors() != 0) begin
            final_errors();
            $display("discard: %s: %s: the port stopped, test ended", CFG_NAME, what);
            return;
          end
        end
      end
      stop_background();
      drain_all(name);
      release_held();
    end
    $display("discard: %s %0d discards, %0d jobs checked, %0d background sectors", CFG_NAME,
             discards, env.sb.done.size(), bg_sent);
    require(discards > 0, "no discard was sent");
    final_errors();
  endtask

endclass
