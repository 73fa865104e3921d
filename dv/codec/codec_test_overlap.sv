// codec_test_overlap: three sectors at t_max with t_max errors each, submitted back to back
// on different decode inputs so that the second and third overlap the first in the solver
// and the Chien search; then the same with a clean sector between two of them. Prints the
// decode latency of each sector (last lane-port read answer to the response edge); the
// datacenter target for every one of them is the t = 72 figure, 400 cycles. Fails when a
// sector is not decoded bit exact or fewer than three were measured.
class codec_test_overlap extends codec_test;

  function new(codec_env env);
    super.new("overlap", env);
  endfunction

  virtual task run();
    codec_vec full[$];
    codec_vec clean[$];
    codec_vec q[$];
    int t_top;
    int n0;
    load_vectors();
    env.set_traffic(100, 2, 6, 100, 0);
    t_top = CFG.t_max;
    select_t_errors(full, t_top);
    select("clean", clean, t_top);
    require(full.size() >= 3 && clean.size() >= 1, "not enough t_max vectors");
    if (full.size() < 3 || clean.size() < 1) return;
    q  = '{full[0], full[1], full[2], full[0], clean[0], full[1]};
    n0 = env.sb.done.size();
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 3; i++) env.submit_dec(q[3*k+i], i % NUM_DEC_PORTS);
      env.wait_idle(name);
    end
    require(env.sb.done.size() == n0 + 6, "not every sector answered");
    for (int i = n0; i < env.sb.done.size(); i++) begin
      codec_scoreboard::done_t d;
      string target;
      d = env.sb.done[i];
      target = "";
      if (CFG_NAME == "datacenter") target = " target <= 400";
      require(d.ok, $sformatf("sector %0d not decoded bit exact", i - n0 + 1));
      $display("overlap: %s group %0d response %0d (%0d errors): latency %0d cycles%s", CFG_NAME,
               (i - n0) / 3 + 1, (i - n0) % 3 + 1, d.vec.nerr, d.latency, target);
      if (CFG_NAME == "datacenter" && d.latency > 400)
        env.sb.error($sformatf(
                     "overlap: sector %0d latency %0d cycles, target 400", i - n0 + 1, d.latency));
    end
  endtask

endclass
