// codec_test: base of the codec tests. Loads every vector file of the configuration (the
// t values the specification names: 4, 17, 40, 72 datacenter; 4, 8 boot), programs the
// erased threshold the files assume, and gives the tests their common helpers.
virtual class codec_test;

  string           name;
  codec_env        env;
  codec_vec_reader files [$];
  int              t_list[$];

  function new(string name, codec_env env);
    this.name = name;
    this.env  = env;
  endfunction

  pure virtual task run();

  function void load_vectors();
    string dir;
    if (!$value$plusargs("CODEC_VEC_DIR=%s", dir)) dir = "dv/tests/cases";
    if (CFG_NAME == "boot") t_list = '{4, 8};
    else t_list = '{4, 17, 40, 72};
    foreach (t_list[i]) begin
      codec_vec_reader r;
      r = new($sformatf("%s/codec_%s_t%0d.hex", dir, CFG_NAME, t_list[i]));
      r.load();
      if (r.t != t_list[i]) $fatal(1, "%s: file holds t=%0d", r.path, r.t);
      if (files.size() != 0 && r.erased_thresh != files[0].erased_thresh) begin
        $fatal(1, "%s: erased threshold differs between vector files", r.path);
      end
      files.push_back(r);
    end
    env.set_erased_thresh(files[0].erased_thresh);
  endfunction

  function codec_vec_reader file_for(int t);
    foreach (files[i]) if (files[i].t == t) return files[i];
    $fatal(1, "%s: no vector file for t=%0d", name, t);
    return null;
  endfunction

  static function bit starts_with(string s, string prefix);
    if (prefix.len() == 0) return 1;
    if (s.len() < prefix.len()) return 0;
    return s.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // Every decode vector of every file whose class starts with prefix ("" for all).
  function void select(string prefix, ref codec_vec out[$], input int t = -1);
    foreach (files[i]) begin
      if (t >= 0 && files[i].t != t) continue;
      foreach (files[i].dec_vecs[j]) begin
        codec_vec v;
        v = files[i].dec_vecs[j];
        if (starts_with(v.cls, prefix)) out.push_back(v);
      end
    end
  endfunction

  // The decode vectors at t with exactly t errors (the clustered ones left out).
  function void select_t_errors(ref codec_vec out[$], input int t);
    select("t_", out, t);
    for (int i = out.size() - 1; i >= 0; i--) begin
      if (out[i].nerr != t || starts_with(out[i].cls, "t_cluster")) out.delete(i);
    end
  endfunction

  function void shuffle(ref codec_vec q[$]);
    for (int i = q.size() - 1; i > 0; i--) begin
      int j;
      codec_vec tmp;
      j = $urandom_range(i);
      tmp = q[i];
      q[i] = q[j];
      q[j] = tmp;
    end
  endfunction

  // Fails when nothing was checked: a check that cannot run fails.
  function void require(bit cond, string what);
    if (!cond) begin
      env.sb.error($sformatf("%s: %s", name, what));
    end
  endfunction

endclass
