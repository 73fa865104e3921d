// codec_test_galois_other_t: the short-plan galois vectors of every t that the main files
// do not cover (datacenter 5..71 but 17 and 40, t = 64 and 65 among them, where the parity
// steps from 14 t to 14 t - 7 bits; boot 5..7): encode of each base and decode of clean,
// t spread, t clustered in parity, t clustered at the end and t+1 errors. A missing file
// fails the test. Prints one galois line per t (the slot rules are the tests failed_slot
// and cluster).
class codec_test_galois_other_t extends codec_test;

  function new(codec_env env);
    super.new("galois_other_t", env);
  endfunction

  virtual task run();
    string dir;
    codec_vec_reader other[$];
    if (!$value$plusargs("CODEC_VEC_DIR=%s", dir)) dir = "dv/tests/cases";
    load_vectors();
    for (int t = int'(CFG.t_min); t <= int'(CFG.t_max); t++) begin
      codec_vec_reader r;
      bit main_t;
      main_t = 0;
      foreach (t_list[i]) if (t_list[i] == t) main_t = 1;
      if (main_t) continue;
      r = new($sformatf("%s/codec_%s_t%0d.hex", dir, CFG_NAME, t));
      r.load();
      if (r.t != t) $fatal(1, "%s: file holds t=%0d", r.path, r.t);
      other.push_back(r);
    end
    env.set_traffic(100, 2, 6, 80, 10);
    foreach (other[i]) begin
      foreach (other[i].enc_vecs[j]) env.submit_enc(other[i].enc_vecs[j]);
      foreach (other[i].dec_vecs[j]) env.submit_dec(other[i].dec_vecs[j]);
      env.wait_idle(name);
      env.print_summary_line(other[i].t);
      require(
          env.sb.total[other[i].t] == other[i].enc_vecs.size() + other[i].dec_vecs.size() &&
              env.sb.matched[other[i].t] == env.sb.total[other[i].t],
          $sformatf("t=%0d: not every vector matched", other[i].t));
    end
    require(other.size() == int'(CFG.t_max - CFG.t_min + 1) - t_list.size(),
            "a t without its vector file");
  endtask

endclass
