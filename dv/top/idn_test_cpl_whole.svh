// idn_test_cpl_whole: whole completions. The host memory model checks, at the moment each
// completion's phase bit becomes visible (at the B response of the burst carrying dword
// 0), that bytes 4 to 15 of the entry already hold this entry's values: visible from an
// earlier burst since the slot's previous phase change, or in the same beat as the phase
// (one beat per entry on datacenter's 512-bit bus, two on boot's 64-bit bus). A 16-entry
// completion ring wraps many times under a mix of reads, programs and erases on every die,
// with random B latency (1 to 300 host cycles), random B valid gaps and read beats
// interleaved across IDs (30 %). The test fails if a completion's phase change was not
// checked or no read burst was interleaved.
class idn_test_cpl_whole extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "cpl_whole");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_cpl_whole t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.cpl_log2 = 4;
    env.axi.lat_min = 1;
    env.axi.lat_max = 300;
    env.axi.b_valid_pct = 50;
    env.mem.cpl_whole_check = 1;
    env.axi.r_interleave_pct = 30;
  endfunction

  virtual task body();
    int unsigned rounds;
    env.sb.check_op_count = 1;
    // At least 80 completions, so the 16-entry ring wraps five times or more.
    rounds = (80 + NUM_DIES - 1) / NUM_DIES;
    if (rounds < 4) rounds = 4;
    for (int unsigned r = 0; r < rounds; r++) begin
      for (int unsigned d = 0; d < NUM_DIES; d++) begin
        int unsigned b;
        b = 500 + 2 * r;
        case ((r + d) % 3)
          0: begin
            env.preload_page(d, b, 0, T_MIN);
            env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), d % 4, 0);
          end
          1: env.fw.post(env.new_program(d, b, 0, T_MIN), d % 4, 0);
          default: env.fw.post(env.new_erase(d, b), d % 4, 0);
        endcase
        if (d % 3 == 2) env.fw.ring_owed_doorbells();
      end
      env.fw.ring_owed_doorbells();
      if (r % 2 == 1) env.fw.wait_idle(400000, $sformatf("after round %0d", r));
    end
    env.fw.wait_idle(400000, "after the last round");
    idn_dv_log::info($sformatf(
                     "cpl_whole: %0d phase changes checked, %0d completions, %0d %s",
                     env.mem.n_phase_flips,
                     env.sb.n_completions,
                     env.fw.cpl_wraps,
                     "ring wraps"
                     ));
    if (env.mem.n_phase_flips < env.sb.n_completions || env.sb.n_completions == 0)
      idn_dv_log::error($sformatf(
                        "cpl_whole: %0d phase changes seen for %0d completions",
                        env.mem.n_phase_flips,
                        env.sb.n_completions
                        ));
    if (env.fw.cpl_wraps < 2) idn_dv_log::error("cpl_whole: the completion ring did not wrap");
    idn_dv_log::info(
        $sformatf("cpl_whole: %0d read bursts interleaved with another ID", env.axi.n_interleaved));
    if (env.axi.n_interleaved == 0)
      idn_dv_log::error("cpl_whole: no read burst was interleaved with another");
  endtask
endclass
