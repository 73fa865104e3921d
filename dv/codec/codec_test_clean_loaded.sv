// codec_test_clean_loaded: a clean sector behind solver-bound sectors. Each round queues
// load_per_port (+CLEAN_LOADED_LOAD, default 3) sectors of t_max with t_max errors on every
// decode port but one, streamed in parallel (the ports' sectors close at about the same
// cycles, so in datacenter more sectors wait for the solvers than there are solvers), and
// starts one clean sector on the remaining port so that its stream ends clean_after
// (+CLEAN_LOADED_AFTER, default 8) cycles after the last loaded batch has closed; its job
// is offered at once. Its latency runs from its last codeword group into the codec (as the
// latency test's decode_latency_clean_cycles) to its response. A round counts only if at
// least as many loaded sectors as solvers were still without a response when the clean
// stream ended (otherwise it measured an idle codec); every round must count. Buffer and
// response ready 100%, buffer latency 2 to 6. Prints the worst over the rounds as
// figure: decode_latency_clean_loaded_cycles <v> cycles target <= 24 (datacenter; boot
// prints the same without a target). Every sector is checked against galois.
class codec_test_clean_loaded extends codec_test_rx;

  localparam int ROUNDS = 8;
  int load_per_port;  // +CLEAN_LOADED_LOAD=<n>, default 3
  int clean_after;  // +CLEAN_LOADED_AFTER=<cycles>, default 8

  function new(codec_env env);
    super.new("clean_loaded", env);
    if (!$value$plusargs("CLEAN_LOADED_LOAD=%d", load_per_port)) load_per_port = 3;
    if (!$value$plusargs("CLEAN_LOADED_AFTER=%d", clean_after)) clean_after = 8;
  endfunction

  virtual task run();
    codec_vec full[$];
    codec_vec clean[$];
    longint worst;
    int counted;
    int min_behind;
    load_vectors();
    env.set_traffic(100, 2, 6, 100, 0);
    select_t_errors(full, CFG.t_max);
    foreach (t_list[i]) select("clean", clean, t_list[i]);
    require(full.size() > 0 && clean.size() > 0, "no t_max or clean vectors");
    if (full.size() == 0 || clean.size() == 0) return;
    for (int p = 0; p < int'(NUM_DEC_PORTS); p++) take_port(p);
    worst = -1;
    counted = 0;
    min_behind = -1;
    for (int r = 0; r < ROUNDS; r++) begin
      int id;
      int tag;
      int cp;
      int behind;
      int n_before;
      int rp;
      longint base;
      int start_g;
      longint n;
      codec_vec cv;
      cp = r % int'(NUM_DEC_PORTS);
      rp = (cp + 1) % int'(NUM_DEC_PORTS);
      cv = clean[r%clean.size()];
      n_before = env.sb.done.size();
      base = rx[rp].groups_taken;
      for (int k = 0; k < load_per_port; k++) begin
        for (int p = 0; p < int'(NUM_DEC_PORTS); p++) begin
          if (p == cp) continue;
          sector(p, full[(r*7+k*3+p)%full.size()], JOB_NORMAL, id, tag);
        end
      end
      // Start the clean stream so that it ends clean_after cycles after the last batch of
      // loaded sectors has closed.
      start_g = load_per_port * codec_rx_driver::groups_of(full[0].cw_bytes) -
          codec_rx_driver::groups_of(cv.cw_bytes) + clean_after;
      n = 0;
      while (rx[rp].groups_taken - base < longint'(start_g) && n < env.hang_cycles) begin
        env.vif.drive_point();
        n++;
      end
      sector(cp, cv, JOB_NORMAL, id, tag);
      rx[cp].drain(200000, "clean sector");
      behind = env.sb.outstanding() - 1;
      wait_response(tag, "clean sector");
      env.wait_idle(name);
      // Find the clean sector's record among the responses of the round.
      for (int i = n_before; i < env.sb.done.size(); i++) begin
        if (env.sb.done[i].vec == cv && env.sb.done[i].ok) begin
          $display("clean_loaded: %s round %0d: clean sector (t=%0d) behind %0d loaded: %0d cycles",
                   CFG_NAME, r, cv.t, behind, env.sb.done[i].latency);
          if (behind >= int'(CFG.num_solvers)) begin
            if (env.sb.done[i].latency > worst) worst = env.sb.done[i].latency;
            counted++;
            if (min_behind < 0 || behind < min_behind) min_behind = behind;
          end
        end
      end
    end
    require(counted == ROUNDS, $sformatf(
            "only %0d of %0d rounds had as many loaded sectors as solvers in flight %s",
            counted,
            ROUNDS,
            "at a correct clean sector's end"
            ));
    if (CFG_NAME == "datacenter")
      $display("figure: decode_latency_clean_loaded_cycles %0d cycles target <= 24", worst);
    else $display("figure: boot_decode_latency_clean_loaded_cycles %0d cycles (no target)", worst);
    $display("clean_loaded: %s %0d rounds, at least %0d loaded sectors in flight at each",
             CFG_NAME, counted, min_behind);
    final_errors();
  endtask

endclass
