// idn_test_cache_wait: the cache-program confirm wait (interface contract, "Cache-program
// confirm wait"). On one die, two-plane programs of consecutive pages (pages 0..PAIRS-1 of
// blocks B and B+1, posted together) whose host data after the first pair comes late: the
// AXI model answers every read burst of those pages' buffers LATE host cycles after its
// address (the first pair's data comes at the normal latency). When the first pair's last
// confirm is due its continuation is not there (its data is late, and its frames are taken
// only once the first pair's data-in has returned its own), while the front end reports a
// program of the die pending (prog_pend), so with REG_CACHE_WAIT at its reset value (4,096
// cycles, read and checked first) the sequencer waits for it and confirms with 15h: the die
// must see two-plane programs and at least one cache program (15h), and the chain must end
// with 10h. The same sequence with REG_CACHE_WAIT = 0 on fresh blocks must use no 15h on
// the die. Every program's completion is checked against the reference model, and every
// page programmed is read back and compared with the model's data.
class idn_test_cache_wait extends idn_test_base;
  localparam int unsigned PAIRS = 4;
  int unsigned late;
  int unsigned die;

  function new(idn_env env_i);
    super.new(env_i, "cache_wait");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_cache_wait t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    // tPROG above a pair's data-in, so that the next pair's data-in can overlap it.
    env.set_die_times(300, 12000, 1500);
    foreach (env.dies[i]) env.dies[i].t_cbsy = 40;
    env.sb.check_plane_fail = 1;
    // Late enough that the continuation is not there at the confirm, early enough that it
    // comes within the wait (the data fetch and encoding of a pair come on top of it).
    late = (CFG_NAME == "datacenter") ? 200 : 600;
    die = 1 % NUM_DIES;
    env.max_cycles = 2000000;
  endfunction

  // The pairs of blocks b and b + 1, pages 0..PAIRS-1; the data of every pair but the
  // first answered late. Returns the die's count of 15h confirms during the sequence.
  task run_pairs(int unsigned b, string what, output int unsigned n_cache);
    int unsigned n0;
    idn_cmd cs[$];
    n0 = env.dies[die].n_prog_cache;
    for (int unsigned p = 0; p < PAIRS; p++) begin
      for (int unsigned pl = 0; pl < 2; pl++) begin
        idn_cmd c;
        c = env.new_program(die, b + pl, p, T_MIN);
        if (p != 0)
          for (int unsigned i = 0; i < c.seg_count; i++)
          env.axi.add_stall(1, c.seg_addr[i], c.seg_addr[i] + c.seg_len[i], 0, late);
        cs.push_back(c);
      end
    end
    foreach (cs[i]) env.fw.post(cs[i], 0, 0);
    env.fw.ring_doorbell(0);
    env.fw.wait_idle(drain_cycles, what);
    env.axi.clear_stalls();
    n_cache = env.dies[die].n_prog_cache - n0;
    idn_dv_log::info($sformatf(
                     "cache_wait: %s: die %0d: %0d programs with 15h, %0d chains ended by 10h",
                     what,
                     die,
                     n_cache,
                     env.dies[die].n_prog_cache_end
                     ));
    if (env.dies[die].prog_chain_open)
      idn_dv_log::error(
          $sformatf("cache_wait: %s: die %0d: a chain is still open (last confirm 15h)", what, die
          ));
    for (int unsigned p = 0; p < PAIRS; p++)
      for (int unsigned pl = 0; pl < 2; pl++)
        env.fw.post(env.new_read(die, b + pl, p, full_mask(), T_MIN), 1 + pl);
    env.fw.wait_idle(drain_cycles, {what, ": read-back"});
  endtask

  virtual task body();
    logic [31:0] v;
    int unsigned n_cache;
    int unsigned end0;
    int unsigned pl0;
    env.apb.read(REG_CACHE_WAIT, v);
    if (v[15:0] != RST_CACHE_WAIT)
      idn_dv_log::error(
          $sformatf("cache_wait: REG_CACHE_WAIT reads %0d, reset is %0d", v[15:0], RST_CACHE_WAIT));
    end0 = env.dies[die].n_prog_cache_end;
    pl0  = env.dies[die].n_prog_2plane;
    run_pairs(40, "REG_CACHE_WAIT at its reset value", n_cache);
    // The case needs two-plane programs: none would leave the test void.
    if (env.dies[die].n_prog_2plane == pl0)
      idn_dv_log::error($sformatf("cache_wait: die %0d saw no two-plane program", die));
    if (n_cache == 0)
      idn_dv_log::error(
          $sformatf(
          "cache_wait: die %0d: no cache program (15h) with REG_CACHE_WAIT %0d", die, RST_CACHE_WAIT
          ));
    else if (env.dies[die].n_prog_cache_end == end0)
      idn_dv_log::error($sformatf("cache_wait: die %0d: no chain ended with 10h", die));
    env.apb.write(REG_CACHE_WAIT, 0);
    run_pairs(44, "REG_CACHE_WAIT = 0", n_cache);
    if (n_cache != 0)
      idn_dv_log::error(
          $sformatf(
          "cache_wait: die %0d: %0d cache programs (15h) with REG_CACHE_WAIT = 0", die, n_cache));
    env.apb.write(REG_CACHE_WAIT, 32'(RST_CACHE_WAIT));
  endtask
endclass
