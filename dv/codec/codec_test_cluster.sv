// codec_test_cluster: t errors on adjacent bits, inside the parity (t_cluster_parity) and
// ending at the last codeword bit so that they fill the last partial lane word
// (t_cluster_last), at every t of the vector files (t = 72 among them in datacenter), decoded
// with the slot rules on. Prints the worst latency per t; fails when a vector is not
// corrected bit exact or none was found.
class codec_test_cluster extends codec_test;

  function new(codec_env env);
    super.new("cluster", env);
  endfunction

  virtual task run();
    load_vectors();
    env.sb.check_slot_rules = 1;
    env.set_traffic(100, 2, 6, 100, 0);
    foreach (files[i]) begin
      codec_vec q[$];
      int n0;
      longint worst;
      select("t_cluster", q, files[i].t);
      require(q.size() >= 2, $sformatf("t=%0d: no clustered-error vectors", files[i].t));
      n0 = env.sb.done.size();
      foreach (q[j]) begin
        env.submit_dec(q[j]);
        env.wait_idle(name);
      end
      worst = 0;
      for (int k = n0; k < env.sb.done.size(); k++) begin
        require(env.sb.done[k].ok, $sformatf("t=%0d: %s", files[i].t, env.sb.done[k].vec.name()));
        if (env.sb.done[k].latency > worst) worst = env.sb.done[k].latency;
      end
      $display("cluster: %s t=%0d %0d clustered sectors, worst latency %0d cycles", CFG_NAME,
               files[i].t, env.sb.done.size() - n0, worst);
    end
  endtask

endclass
