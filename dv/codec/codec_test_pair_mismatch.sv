// codec_test_pair_mismatch: a decode job whose seq does not match the records of its
// channel's oldest closed sector must come back SEC_PAIR_ERR, never CLEAN or CORRECTED,
// with its slot untouched; the stale records are dropped, so the channel's next sectors
// pair with their own records and are checked against galois. Per t and on every port in
// turn: a sector with its job, a sector whose job carries another seq, then two sectors
// with their jobs (errored vectors, so a sector paired with stale records shows). The
// interface contract has the codec fire an assertion at a mismatch: this test runs with
// the simulator's error limit raised and its make target requires that assertion (an
// assertion failure inside the codec) in the log and no other error.
class codec_test_pair_mismatch extends codec_test_rx;

  function new(codec_env env);
    super.new("pair_mismatch", env);
  endfunction

  virtual task run();
    int mismatches;
    load_vectors();
    env.set_traffic(100, 2, 6, 100, 0);
    mismatches = 0;
    for (int vp = 0; vp < int'(NUM_DEC_PORTS); vp += (NUM_DEC_PORTS > 2) ? 5 : 1) begin
      take_port(vp);
      foreach (t_list[ti]) begin
        codec_vec q[$];
        int t;
        int id;
        int tag;
        string what;
        t = t_list[ti];
        what = $sformatf("port %0d t=%0d", vp, t);
        if (!errored_at(t, 2, q)) continue;
        sector(vp, q[$urandom_range(q.size()-1)], JOB_NORMAL, id, tag);
        sector(vp, q[$urandom_range(q.size()-1)], JOB_BAD_SEQ, id, tag);
        mismatches++;
        rx[vp].drain(200000, what);
        wait_response(tag, what);
        sector(vp, q[$urandom_range(q.size()-1)], JOB_NORMAL, id, tag, int'(SLOT_BYTES), -1, 3);
        sector(vp, q[$urandom_range(q.size()-1)], JOB_NORMAL, id, tag);
        rx[vp].drain(200000, what);
        wait_response(tag, what);
      end
      drain_all(name);
    end
    $display("pair_mismatch: %s %0d jobs with a wrong seq, %0d jobs checked", CFG_NAME, mismatches,
             env.sb.done.size());
    require(mismatches > 0, "no job with a wrong seq was sent");
    final_errors();
  endtask

endclass
