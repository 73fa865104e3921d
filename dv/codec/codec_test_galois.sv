// codec_test_galois: every galois vector of the configuration, encode and decode, with a
// few jobs in flight, the buffer at random latency 2-6 and light response backpressure.
// Prints one line per t: galois: <config> t=<t> <matched>/<total> match. The clustered-error
// vectors (classes t_cluster_*) belong to the test cluster and are left out here.
class codec_test_galois extends codec_test;

  function new(codec_env env);
    super.new("galois", env);
  endfunction

  virtual task run();
    int n_dec[int];
    load_vectors();
    env.set_traffic(100, 2, 6, 80, 10);
    foreach (files[i]) begin
      foreach (files[i].enc_vecs[j]) env.submit_enc(files[i].enc_vecs[j]);
      foreach (files[i].dec_vecs[j]) begin
        if (starts_with(files[i].dec_vecs[j].cls, "t_cluster")) continue;
        env.submit_dec(files[i].dec_vecs[j]);
        n_dec[files[i].t]++;
      end
      env.wait_idle(name);
    end
    foreach (files[i]) begin
      int t;
      t = files[i].t;
      env.print_summary_line(t);
      require(env.sb.total[t] == files[i].enc_vecs.size() + n_dec[t], $sformatf(
              "t=%0d: not every vector was checked", t));
    end
  endtask

endclass
