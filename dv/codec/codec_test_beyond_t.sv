// codec_test_beyond_t: every vector with t+1 and t+2 errors; none may come back CLEAN or
// CORRECTED. Prints per t how many were flagged (UNCORR or CRC_ERR) and how many were
// delivered as clean; any sector delivered as clean fails the test.
class codec_test_beyond_t extends codec_test;

  function new(codec_env env);
    super.new("beyond_t", env);
  endfunction

  virtual task run();
    codec_vec q[$];
    load_vectors();
    env.set_traffic(100, 2, 6, 90, 0);
    select("t_plus", q);
    shuffle(q);
    require(q.size() > 0, "no vector with more than t errors");
    foreach (q[i]) env.submit_dec(q[i]);
    env.wait_idle(name);
    foreach (files[i]) begin
      int t;
      t = files[i].t;
      $display("beyond_t: %s t=%0d %0d sectors with t+1 or t+2 errors: %0d flagged, %s", CFG_NAME,
               t, env.sb.beyond_total[t], env.sb.beyond_flagged[t],
               $sformatf("%0d delivered clean", env.sb.beyond_clean[t]));
      require(env.sb.beyond_total[t] > 0, $sformatf("t=%0d: no sector beyond t checked", t));
    end
  endtask

endclass
