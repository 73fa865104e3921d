// idn_test_random: a random stream on fixed seeds over all four rings and many dies:
// reads of preloaded pages at random t with random masks and 0..t errors per sector (some
// sectors t+1), programs of fresh pages that are read back later, erases of their own
// blocks, raw reads, with random AXI latency and backpressure and random NAND timing
// registers. Every command is predicted by the reference model.
class idn_test_random extends idn_test_base;
  int unsigned num_cmds = 120;

  function new(idn_env env_i);
    super.new(env_i, "random");
  endfunction

  virtual function void setup();
    super.setup();
    env.tm.randomize_values();
    env.axi.ar_ready_pct = 40 + $urandom % 60;
    env.axi.r_valid_pct  = 40 + $urandom % 60;
    env.axi.w_ready_pct  = 40 + $urandom % 60;
    env.fw.ring_weight   = '{1 + $urandom % 4, 1 + $urandom % 4, 1 + $urandom % 4, 1};
    env.set_die_times(200 + $urandom % 400, 600 + $urandom % 600, 1000);
    env.fw.poll_rb = $urandom % 2;
    // Small rings: submission and completion rings wrap, and a slow reaper fills the
    // completion ring so that the block must wait for REG_CPL_HEAD.
    env.fw.ring_log2 = '{4, 5, 3, 6};
    env.fw.cpl_log2 = 4;
    env.fw.reap_interval = ($urandom % 2) ? 8 : 300;
    if ($test$plusargs("RANDOM_CMDS")) void'($value$plusargs("RANDOM_CMDS=%d", num_cmds));
  endfunction

  virtual task body();
    int unsigned page_t[longint unsigned];
    int unsigned programmed[$];
    int unsigned next_prog_page[int unsigned];
    idn_cmd last_read[longint unsigned];
    // Preload four pages per die on blocks 100/101.
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        int unsigned t;
        t = T_MIN + $urandom % (T_MAX - T_MIN + 1);
        env.preload_page(d, 100 + (k % 2), k / 2, t);
        page_t[idn_ref_model::key(d, idn_ref_model::row_of(100+(k%2), k/2))] = t;
      end
      next_prog_page[d] = 0;
    end
    for (int unsigned i = 0; i < num_cmds; i++) begin
      int unsigned kind;
      int unsigned d;
      int unsigned ring;
      idn_cmd c;
      kind = $urandom % 100;
      d = $urandom % NUM_DIES;
      ring = $urandom % 4;
      if (kind < 60) begin
        int unsigned k;
        int unsigned row;
        int unsigned t;
        int unsigned mask;
        k = $urandom % 4;
        row = idn_ref_model::row_of(100 + (k % 2), k / 2);
        t = page_t[idn_ref_model::key(d, row)];
        mask = ($urandom % full_mask()) + 1;
        // Flips are injected only when no earlier read of the page is still in flight:
        // the die applies them at its next array read of the page.
        if (!last_read.exists(
                idn_ref_model::key(d, row)
            ) || last_read[idn_ref_model::key(
                d, row
            )].done) begin
          for (int unsigned s = 0; s < PAGE_SECTORS; s++) begin
            int unsigned e;
            if (!mask[s]) continue;
            e = ($urandom % 10 == 0) ? t + 1 : $urandom % (t + 1);
            env.inject_random(d, row, s, t, e, 1);
          end
        end
        c = env.new_read(d, 100 + (k % 2), k / 2, mask, t);
        last_read[idn_ref_model::key(d, row)] = c;
        // Reads of one page go through one ring: the block keeps the order of commands to a
        // block only as it fetches them, and rings are fetched in any interleaving.
        ring = (d + k) % 4;
      end else if (kind < 85) begin
        int unsigned pg;
        pg = next_prog_page[d];
        next_prog_page[d]++;
        c = env.new_program(d, 110 + (pg % 2), pg / 2, T_MIN + $urandom % (T_MAX - T_MIN + 1));
        programmed.push_back((d << 16) | pg);
      end else if (kind < 92) begin
        c = env.new_erase(d, 120 + 2 * ($urandom % 4));
      end else begin
        int unsigned k;
        k = $urandom % 4;
        c = env.new_read(d, 100 + (k % 2), k / 2, ($urandom % full_mask()) + 1, T_MIN, 1);
        ring = (d + k) % 4;
        last_read[idn_ref_model::key(d, idn_ref_model::row_of(100+(k%2), k/2))] = c;
      end
      env.fw.post(c, ring, ($urandom % 4) != 0);
      if ($urandom % 8 == 0) env.wait_cycles($urandom % 2000);
    end
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    env.fw.wait_idle(800000, "after the random stream");
    // Read back every programmed page at its t.
    foreach (programmed[i]) begin
      int unsigned d;
      int unsigned pg;
      idn_cmd c;
      int state[];
      byte unsigned data[];
      d  = programmed[i] >> 16;
      pg = programmed[i] & 16'hFFFF;
      env.model.page_of(d, idn_ref_model::row_of(110 + (pg % 2), pg / 2), data, state);
      if (state[0] <= 0) continue;
      c = env.new_read(d, 110 + (pg % 2), pg / 2, full_mask(), state[0]);
      env.fw.post(c, i % 4);
    end
  endtask
endclass
