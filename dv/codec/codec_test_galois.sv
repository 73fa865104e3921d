// codec_test_galois: every galois vector of the configuration, encode and decode, with a
// few jobs in flight, the buffer at random latency 2-6 and light response backpressure.
// Prints one line per t: galois: <config> t=<t> <matched>/<total> match.
class codec_test_galois extends codec_test;

  function new(codec_env env);
    super.new("galois", env);
  endfunction

  virtual task run();
    load_vectors();
    env.set_traffic(100, 2, 6, 80, 10);
    foreach (files[i]) begin
      foreach (files[i].enc_vecs[j]) env.submit_enc(files[i].enc_vecs[j]);
      foreach (files[i].dec_vecs[j]) env.submit_dec(files[i].dec_vecs[j]);
      env.wait_idle(name);
    end
    foreach (files[i]) begin
      int t;
      t = files[i].t;
      env.print_summary_line(t);
      require(env.sb.total[t] == files[i].enc_vecs.size() + files[i].dec_vecs.size(), $sformatf(
              "t=%0d: not every vector was checked", t));
    end
  endtask

endclass
