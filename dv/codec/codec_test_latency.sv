// codec_test_latency: decode latency of single sectors on an idle codec, rsp_ready_i
// high and buffer ready, latency 2-6. Measured from the edge of the last read answer
// on the lane's buffer port for the sector (the last codeword word delivered to the lane)
// to the response edge. Datacenter: t = 72 with 72 errors (target at most 400 cycles) and
// clean sectors of every t (target at most 24 cycles). Boot: the same at t = 8, no target.
class codec_test_latency extends codec_test;

  function new(codec_env env);
    super.new("latency", env);
  endfunction

  local task measure(codec_vec q[$], output longint worst, output int n);
    worst = -1;
    n = 0;
    foreach (q[i]) begin
      int n_before;
      n_before = env.sb.done.size();
      env.submit_dec(q[i]);
      env.wait_idle(name);
      if (env.sb.done.size() != n_before + 1) continue;
      if (!env.sb.done[n_before].ok) continue;
      if (env.sb.done[n_before].latency > worst) worst = env.sb.done[n_before].latency;
      n++;
    end
  endtask

  virtual task run();
    codec_vec full[$];
    longint worst_full;
    longint worst_clean;
    int n_full;
    int n_clean;
    int t_top;
    load_vectors();
    env.set_traffic(100, 2, 6, 100, 0);
    t_top = CFG.t_max;
    select_t_errors(full, t_top);
    measure(full, worst_full, n_full);
    worst_clean = -1;
    n_clean = 0;
    foreach (t_list[i]) begin
      codec_vec clean_t[$];
      longint worst_t;
      int n_t;
      select("clean", clean_t, t_list[i]);
      measure(clean_t, worst_t, n_t);
      $display("latency: %s clean sector at t=%0d: worst %0d cycles over %0d sectors", CFG_NAME,
               t_list[i], worst_t, n_t);
      if (worst_t > worst_clean) worst_clean = worst_t;
      n_clean += n_t;
    end
    require(n_full > 0, $sformatf("no t=%0d sector with %0d errors decoded correctly", t_top, t_top
            ));
    require(n_clean > 0, "no clean sector decoded correctly");
    if (CFG_NAME == "datacenter") begin
      $display("figure: decode_latency_t72_cycles %0d cycles target <= 400", worst_full);
      $display("figure: decode_latency_clean_cycles %0d cycles target <= 24", worst_clean);
    end else begin
      $display("figure: boot_decode_latency_t%0d_cycles %0d cycles (no target)", t_top, worst_full);
      $display("figure: boot_decode_latency_clean_cycles %0d cycles (no target)", worst_clean);
    end
    $display("latency: %s worst of %0d sectors at t=%0d with %0d errors, %0d clean sectors",
             CFG_NAME, n_full, t_top, t_top, n_clean);
  endtask

endclass
