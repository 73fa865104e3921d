// codec_test_t_switch: t changes on every sector, back to back, on every decode input at
// once, with encode and raw jobs mixed in, so that sectors of different t are in the
// syndrome lanes, the solvers and the Chien search together.
class codec_test_t_switch extends codec_test;

  function new(codec_env env);
    super.new("t_switch", env);
  endfunction

  virtual task run();
    codec_vec pool[$];
    codec_vec order[$];
    int last_t;
    int switches;
    load_vectors();
    env.set_traffic(100, 2, 6, 100, 0);
    select("", pool);
    shuffle(pool);
    // Order the decode vectors so that t differs from one sector to the next.
    last_t   = -1;
    switches = 0;
    while (pool.size() != 0) begin
      int pick;
      pick = 0;
      foreach (pool[i]) begin
        if (pool[i].t != last_t) begin
          pick = i;
          break;
        end
      end
      if (last_t >= 0 && pool[pick].t != last_t) switches++;
      last_t = pool[pick].t;
      order.push_back(pool[pick]);
      pool.delete(pick);
    end
    foreach (order[i]) begin
      env.submit_dec(order[i]);
      if (i % 6 == 0) env.submit_enc(files[i%files.size()].enc_vecs[(i/6)%8]);
      if (i % 9 == 0) env.submit_raw();
    end
    env.wait_idle(name);
    $display("t_switch: %s %0d jobs checked, %0d of %0d decode sectors change t", CFG_NAME,
             env.sb.done.size(), switches, order.size() - 1);
    require(switches > order.size() / 2, "t did not change between most sectors");
  endtask

endclass
