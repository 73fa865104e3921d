// codec_test_stream_overlap: on every decode port at once, sectors streamed back to back
// with their jobs late: each sector's job is offered only after 2 to 40 groups of the next
// sector's stream have been taken (or when no stream follows), so a stream overlaps an
// earlier sector's job; every second sector is streamed as a stride (the codeword and its
// tail, up to the slot size, the bytes past the codeword random), the others as the
// codeword alone. Every decode vector of every t (those beyond t too), random idle cycles
// in the streams, buffer ready 80%, responses ready 80%. Every sector is checked against
// galois; sectors with more than t errors must not be delivered clean.
class codec_test_stream_overlap extends codec_test_rx;

  function new(codec_env env);
    super.new("stream_overlap", env);
  endfunction

  virtual task run();
    codec_vec pool[$];
    int strides;
    int late;
    load_vectors();
    env.set_traffic(80, 2, 6, 80, 0);
    for (int p = 0; p < int'(NUM_DEC_PORTS); p++) begin
      take_port(p);
      rx[p].idle_pct = 5;
      rx[p].gap_max  = 2;
    end
    select("", pool);
    shuffle(pool);
    strides = 0;
    late = 0;
    foreach (pool[i]) begin
      int p;
      int id;
      int tag;
      int nbytes;
      int ov;
      p = i % int'(NUM_DEC_PORTS);
      nbytes = 0;
      if (i % 2 == 1) begin
        nbytes = $urandom_range(int'(SLOT_BYTES), pool[i].cw_bytes);
        strides++;
      end
      ov = $urandom_range(40, 2);
      late++;
      sector(p, pool[i], JOB_NORMAL, id, tag, nbytes, -1, ov);
      // Keep a bounded number of sectors queued per port.
      while (rx[p].sq.size() > 3) env.vif.drive_point();
    end
    drain_all(name);
    $display("stream_overlap: %s %0d jobs checked, %0d strides, %0d late jobs", CFG_NAME,
             env.sb.done.size(), strides, late);
    require(env.sb.done.size() == pool.size(), "not every sector was checked");
    require(strides > 0, "no stride was streamed");
    final_errors();
  endtask

endclass
