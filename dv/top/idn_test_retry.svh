// idn_test_retry: read retry through the feature table. (a) t+1 errors on the first read
// only, retry_max 2: SUCCESS with one retry, the die sees a set-features write of table
// entry 0 at the retry feature address and the default written afterwards. (b) t+1
// errors on every read, retry_max 2: UNCORRECTABLE or CRC_ERROR after two retries, table
// entries 0 and 1 written, then the default. (c) retry_max 0: no retry, no feature write.
class idn_test_retry extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "retry");
  endfunction

  // The writes other than the default must be table entries 0, 1, ... in order, one per
  // retry; the default must be written after the last retry (the specification does not
  // say whether it is also written between retries, so defaults in between are accepted).
  function void check_feats(int unsigned d, int unsigned entries, string what);
    idn_nand_die die;
    logic [31:0] seen[$];
    bit bad;
    die = env.dies[d];
    bad = 0;
    foreach (die.feat_log[i]) begin
      if (die.feat_log[i].addr != env.fw.retry_feat_addr) begin
        idn_dv_log::error($sformatf("retry %s: feature write to %h", what, die.feat_log[i].addr));
        bad = 1;
      end
      if (die.feat_log[i].value != env.fw.retry_default) seen.push_back(die.feat_log[i].value);
    end
    if (seen.size() != entries) bad = 1;
    for (int unsigned k = 0; k < seen.size() && k < entries; k++) begin
      if (seen[k] != env.fw.retry_table[k]) bad = 1;
    end
    if (entries != 0 && (die.feat_log.size() == 0 ||
                         die.feat_log[die.feat_log.size()-1].value != env.fw.retry_default))
      bad = 1;
    if (entries == 0 && die.feat_log.size() != 0) bad = 1;
    if (bad) begin
      idn_dv_log::error(
          $sformatf(
          "retry %s: die %0d feature writes are not %0d retries, then the default", what, d, entries
          ));
      foreach (die.feat_log[i])
      idn_dv_log::info($sformatf(
                       "retry %s: feature write %0d: address %h value %h cycle %0d",
                       what,
                       i,
                       die.feat_log[i].addr,
                       die.feat_log[i].value,
                       die.feat_log[i].at
                       ));
    end
    if (entries != 0) env.cov.sample_event(idn_coverage::EV_RETRY_FEAT);
  endfunction

  virtual task body();
    idn_cmd c;
    int unsigned t;
    t = T_MIN + 1;
    // (a) first read only
    env.preload_page(11 % NUM_DIES, 50, 0, t);
    env.inject_random(11 % NUM_DIES, idn_ref_model::row_of(50, 0), 1, t, t + 1, 1);
    c = env.new_read(11 % NUM_DIES, 50, 0, full_mask(), t, 0, 2);
    env.fw.post(c, 0);
    // (b) every read
    env.preload_page(12 % NUM_DIES, 50, 0, t);
    env.inject_random(12 % NUM_DIES, idn_ref_model::row_of(50, 0), 0, t, t + 1, 0);
    env.fw.post(env.new_read(12 % NUM_DIES, 50, 0, 1, t, 0, 2), 1);
    // (c) no retry allowed
    env.preload_page(13 % NUM_DIES, 50, 0, t);
    env.inject_random(13 % NUM_DIES, idn_ref_model::row_of(50, 0), 0, t, t + 1, 1);
    env.fw.post(env.new_read(13 % NUM_DIES, 50, 0, 1, t, 0, 0), 2);
    env.fw.wait_idle(400000, "after the retries");
    check_feats(11 % NUM_DIES, 1, "(a)");
    check_feats(12 % NUM_DIES, 2, "(b)");
    check_feats(13 % NUM_DIES, 0, "(c)");
  endtask
endclass
