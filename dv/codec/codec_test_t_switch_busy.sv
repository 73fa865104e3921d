// codec_test_t_switch_busy: t changing between back-to-back sectors while earlier sectors
// are still in the solvers. Every decode vector with errors (t/2 to t+2 errors, so every
// sector goes to a solver), ordered so that t changes from one sector to the next on each
// port, streamed back to back on every decode port at once with each job overlapping the
// next stream; encode jobs mixed in. A sector counts as a switch under load when, once it
// is queued (at most two ahead of its port's stream), a decode sector of another t is still
// without a response; most sectors must be such switches. Every sector is checked against
// galois.
class codec_test_t_switch_busy extends codec_test_rx;

  function new(codec_env env);
    super.new("t_switch_busy", env);
  endfunction

  virtual task run();
    codec_vec pool[$];
    codec_vec order[$];
    int last_t[NUM_DEC_PORTS];
    int busy_switches;
    load_vectors();
    env.set_traffic(100, 2, 6, 100, 0);
    select("", pool);
    for (int i = pool.size() - 1; i >= 0; i--)
      if (pool[i].nerr < (pool[i].t + 1) / 2 || pool[i].is_erased_vec()) pool.delete(i);
    shuffle(pool);
    foreach (last_t[p]) last_t[p] = -1;
    for (int p = 0; p < int'(NUM_DEC_PORTS); p++) take_port(p);
    busy_switches = 0;
    // Order per port: round robin over ports, each sector of another t than the port's last.
    while (pool.size() != 0) begin
      int p;
      int pick;
      p = order.size() % int'(NUM_DEC_PORTS);
      pick = 0;
      foreach (pool[i]) begin
        if (pool[i].t != last_t[p]) begin
          pick = i;
          break;
        end
      end
      last_t[p] = pool[pick].t;
      order.push_back(pool[pick]);
      pool.delete(pick);
    end
    foreach (order[i]) begin
      int p;
      int id;
      int tag;
      bit other_t_busy;
      p = i % int'(NUM_DEC_PORTS);
      sector(p, order[i], JOB_NORMAL, id, tag, 0, -1, 3);
      if (i % 8 == 0) env.submit_enc(files[i%files.size()].enc_vecs[(i/8)%8]);
      while (rx[p].sq.size() > 2) env.vif.drive_point();
      // A sector of another t still in flight when this one was queued.
      other_t_busy = 0;
      foreach (env.sb.pend[k]) begin
        if (env.sb.pend[k].vec != null && env.sb.pend[k].mode == CODEC_DEC &&
            env.sb.pend[k].vec.t != order[i].t && k != tag)
          other_t_busy = 1;
      end
      if (other_t_busy) busy_switches++;
    end
    drain_all(name);
    $display("t_switch_busy: %s %0d jobs checked, %0d of %0d decode sectors queued %s", CFG_NAME,
             env.sb.done.size(), busy_switches, order.size(),
             "while a sector of another t was in flight");
    require(busy_switches > order.size() / 2, "t did not change under load for most sectors");
    final_errors();
  endtask

endclass
