// codec_test_throughput: decode throughput with many sectors over every lane: t = 40 with
// 20 errors per sector in datacenter (t = 8 with 4 errors in boot), jobs queued on every
// decode input, rsp_ready_i high, buffer ready at latency 2-6. Bytes of corrected sector
// data (sector_bytes per sector) delivered per core cycle, over the window from the
// response of sector WARMUP to the last response.
class codec_test_throughput extends codec_test;

  localparam int NUM_SECTORS = 160;
  localparam int WARMUP = 16;

  function new(codec_env env);
    super.new("throughput", env);
  endfunction

  virtual task run();
    codec_vec q[$];
    int t_run;
    int first;
    longint e0;
    longint e1;
    int n;
    real bpc;
    load_vectors();
    env.set_traffic(100, 2, 6, 100, 0);
    t_run = (CFG_NAME == "datacenter") ? 40 : 8;
    select("half", q, t_run);
    require(q.size() > 0, "no vector with t/2 errors");
    if (q.size() == 0) return;
    first = env.sb.done.size();
    for (int i = 0; i < NUM_SECTORS; i++) env.submit_dec(q[i%q.size()]);
    env.wait_idle(name);
    n = 0;
    for (int i = first; i < env.sb.done.size(); i++) if (env.sb.done[i].ok) n++;
    require(n == NUM_SECTORS, "not every sector decoded correctly");
    e0  = env.sb.done[first+WARMUP].rsp_edge;
    e1  = env.sb.done[env.sb.done.size()-1].rsp_edge;
    bpc = real'((NUM_SECTORS - WARMUP - 1) * SECTOR_BYTES) / real'(e1 - e0);
    if (CFG_NAME == "datacenter") begin
      $display("figure: codec_t40_bytes_per_cycle %0.2f bytes/cycle target >= 26", bpc);
    end else begin
      $display("figure: boot_codec_t8_bytes_per_cycle %0.2f bytes/cycle (no target)", bpc);
    end
    $display("throughput: %s %0d sectors at t=%0d with %0d errors, window %0d cycles", CFG_NAME,
             NUM_SECTORS, t_run, t_run / 2, e1 - e0);
  endtask

endclass
