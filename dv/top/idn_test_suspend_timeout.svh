// idn_test_suspend_timeout: a read that suspends a program with the program's die time-out
// landing in the same cycle. The program time-out is 3,000 cycles against a tPROG of
// 30,000, so the program times out; the read is posted so that its suspend reaches the die
// from 150 cycles before to 150 cycles after the time-out, one offset per round. Each
// command completes exactly once: the program TIMEOUT (the time-out counts only its busy
// time, so a suspend delays it but does not avoid it) and the read SUCCESS with its data,
// TIMEOUT, or CHAN_RESET; the die is reset and serves a read afterwards; frames and tags
// come back (checked at the end). Fails when no read suspended a program at all.
class idn_test_suspend_timeout extends idn_test_base;
  int unsigned rounds = 8;
  int unsigned tmo = 3000;

  function new(idn_env env_i);
    super.new(env_i, "suspend_timeout");
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.suspend_en = 1;
    env.set_suspend_opcodes(8'h61, 8'hD2);
    env.set_die_times(300, 30000, 40000);
    env.fw.timeout_prog = tmo;
    env.max_cycles = 1500000;
    void'($value$plusargs("RACE_ROUNDS=%d", rounds));
  endfunction

  virtual task body();
    int unsigned d;
    int unsigned lat;
    d = (DIES_PER_CH + 1) % NUM_DIES;
    begin
      int unsigned n_before;
      longint unsigned t0;
      n_before = env.dies[d].n_read;
      env.preload_page(d, 57, 0, T_MIN);
      t0 = env.cycle;
      env.fw.post(env.new_read(d, 57, 0, full_mask(), T_MIN), 0);
      while (env.dies[d].n_read == n_before && env.cycle - t0 < 100000) env.wait_cycles(1);
      lat = int'(env.cycle - t0);
      env.fw.wait_idle(100000, "after the latency read");
    end
    for (int unsigned i = 0; i < rounds; i++) begin
      idn_cmd p;
      idn_cmd r;
      int off;
      int unsigned resets;
      longint unsigned start;
      int unsigned n;
      off = -150 + int'(i * 300 / rounds);
      resets = env.dies[d].n_reset;
      env.preload_page(d, 57, 1 + i % 4, T_MIN);
      p = env.new_program(d, 56, i, T_MIN);
      p.expect_timeout_or_ok = 1;
      env.fw.post(p, 1);
      n = 0;
      while (env.dies[d].arr_op != idn_nand_die::ARR_PROG && n < 200000) begin
        env.wait_cycles(1);
        n++;
      end
      start = env.dies[d].now;
      while (longint'(env.dies[d].now) < longint'(start) + longint'(tmo) + longint'(off) -
             longint'(lat))
      env.wait_cycles(1);
      r = env.new_read(d, 57, 1 + i % 4, full_mask(), T_MIN);
      r.expect_timeout_or_ok = 1;
      env.fw.post(r, 2);
      p.st_allowed.push_back(ST_CHAN_RESET);
      r.st_allowed.push_back(ST_CHAN_RESET);
      env.fw.wait_idle(300000, $sformatf("after time-out round %0d (offset %0d)", i, off));
      if (p.done && p.cpl.status != ST_TIMEOUT && p.cpl.status != ST_CHAN_RESET)
        idn_dv_log::error(
            $sformatf(
            "suspend_timeout: round %0d: program completed %h past its time-out", i, p.cpl.status));
      if (env.dies[d].n_reset == resets)
        idn_dv_log::error($sformatf("suspend_timeout: round %0d: the die was not reset", i));
      env.cov.sample_event(idn_coverage::EV_TIMEOUT);
      env.preload_page(d, 58, i % 4, T_MIN);
      env.fw.post(env.new_read(d, 58, i % 4, full_mask(), T_MIN), 3);
      env.fw.wait_idle(100000, "after the read past the time-out");
    end
    idn_dv_log::info($sformatf(
                     "suspend_timeout: %0d rounds, %0d suspends, %0d resets of die %0d",
                     rounds,
                     env.dies[d].n_suspend,
                     env.dies[d].n_reset,
                     d
                     ));
    if (env.dies[d].n_suspend == 0)
      idn_dv_log::error("suspend_timeout: no read suspended a program: the race was not reached");
  endtask
endclass
