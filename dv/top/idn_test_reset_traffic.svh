// idn_test_reset_traffic: both resets asserted while reads and programs are in flight on
// many dies. Commands of before the reset are dropped from the scoreboard (their
// completions are lost with the reset). After the reset the firmware programs the
// registers again, resets every die by descriptor, and runs fresh reads and programs,
// which are checked in full; pages touched by the interrupted programs are not read.
class idn_test_reset_traffic extends idn_test_base;
  function new(idn_env env_i);
    super.new(env_i, "reset_traffic");
  endfunction

  virtual task body();
    int unsigned n;
    n = (NUM_DIES < 8) ? NUM_DIES : 8;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned d;
      d = (i * 3) % NUM_DIES;
      env.preload_page(d, 90, 0, T_MIN);
      env.preload_page(d, 92, 0, T_MAX);
      env.fw.post(env.new_read(d, 90, 0, full_mask(), T_MIN), i % 4, 0);
      env.fw.post(env.new_program(d, 94, 0, T_MIN), (i + 1) % 4, 0);
    end
    for (int unsigned r = 0; r < 4; r++) env.fw.ring_doorbell(r);
    env.wait_cycles(3000 + $urandom % 2000);
    idn_dv_log::info($sformatf(
                     "reset_traffic: reset with %0d commands pending", env.sb.pending.size()));
    env.fw.reaper_on = 0;
    env.reset_block(30);
    env.cov.sample_event(idn_coverage::EV_RESET_TRAFFIC);
    env.fw.reset_state();
    env.fw.configure();
    for (int unsigned d = 0; d < NUM_DIES; d++) env.fw.post(env.new_reset(d), d % 4);
    env.fw.wait_idle(200000, "after the die resets");
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned d;
      d = (i * 3) % NUM_DIES;
      env.fw.post(env.new_read(d, 92, 0, full_mask(), T_MAX), i % 4);
      env.fw.post(env.new_program(d, 96, 0, T_MAX), (i + 2) % 4);
    end
    env.fw.wait_idle(400000, "after the traffic past the reset");
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned d;
      d = (i * 3) % NUM_DIES;
      env.fw.post(env.new_read(d, 96, 0, full_mask(), T_MAX), i % 4);
    end
  endtask
endclass
