// idn_test_suspend_race: a read that suspends a program just as the program's tPROG ends.
// The cycles from posting a read to its command reaching an idle die are measured first;
// then for each of N programs (every third with an injected status FAIL) a read of another
// block of the same die is posted so that it reaches the die from 240 cycles before to 120
// cycles after the end of tPROG. A suspend that reaches the die after tPROG ended is
// ignored by the die model, as by a real die (the status then reads ready with ARDY high
// and the program's FAIL bit); a resume with nothing suspended fails the test. Every
// program must complete with its own status (PROGRAM_FAIL where injected, else SUCCESS
// with its page checked on the die, as the reference model predicts at posting), the
// status agreeing with the result the die logged for its row, never the read's; every read
// SUCCESS with its data; every suspend the die took resumed, and the die not left
// suspended.
class idn_test_suspend_race extends idn_test_base;
  int unsigned rounds = 12;

  function new(idn_env env_i);
    super.new(env_i, "suspend_race");
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.suspend_en = 1;
    env.set_suspend_opcodes(8'h61, 8'hD2);
    env.set_die_times(300, 5000, 8000);
    void'($value$plusargs("RACE_ROUNDS=%d", rounds));
  endfunction

  // Cycles from the start of a post to the die taking the read's confirm.
  task measure_latency(int unsigned d, output int unsigned lat);
    int unsigned n_before;
    longint unsigned t0;
    n_before = env.dies[d].n_read;
    env.preload_page(d, 53, 0, T_MIN);
    t0 = env.cycle;
    env.fw.post(env.new_read(d, 53, 0, full_mask(), T_MIN), 0);
    while (env.dies[d].n_read == n_before && env.cycle - t0 < 100000) env.wait_cycles(1);
    lat = int'(env.cycle - t0);
    env.fw.wait_idle(100000, "after the latency read");
  endtask

  // The program's completion status against the result the die logged for its row.
  function void check_own_status(idn_cmd p, int unsigned d, int unsigned i);
    int unsigned row;
    bit failed;
    row = idn_ref_model::row_of(p.block, p.page);
    if (!p.done) return;  // the scoreboard reports it at the end
    if (!env.dies[d].prog_log.exists(row)) begin
      idn_dv_log::error($sformatf(
                        "suspend_race: round %0d: %s completed %h but the die ran no program there",
                        i,
                        p.describe(),
                        p.cpl.status
                        ));
      return;
    end
    failed = env.dies[d].prog_log[row].fail_mask[0] | env.dies[d].prog_log[row].fail_mask[1];
    if ((p.cpl.status == ST_PROGRAM_FAIL) != failed ||
        !(p.cpl.status inside {ST_SUCCESS, ST_PROGRAM_FAIL}))
      idn_dv_log::error($sformatf(
                        "suspend_race: round %0d: %s completed %h, the die's program %s",
                        i,
                        p.describe(),
                        p.cpl.status,
                        failed ? "failed" : "passed"
                        ));
  endfunction

  virtual task body();
    int unsigned d;
    int unsigned lat;
    int unsigned landed;
    d = 3 % NUM_DIES;
    measure_latency(d, lat);
    idn_dv_log::info($sformatf("suspend_race: read post to die %0d takes %0d cycles", d, lat));
    for (int unsigned i = 0; i < rounds; i++) begin
      idn_cmd p;
      idn_cmd r;
      int off;
      longint at;
      int unsigned n;
      off = -240 + int'(i * 360 / rounds);
      env.preload_page(d, 51, i % CFG.pages_per_block, T_MIN);
      if (i % 3 == 1) env.inject_prog_fail(d, idn_ref_model::row_of(50, i));
      p = env.new_program(d, 50, i, T_MIN);
      env.fw.post(p, 1);
      n = 0;
      while (env.dies[d].arr_op != idn_nand_die::ARR_PROG && n < 200000) begin
        env.wait_cycles(1);
        n++;
      end
      at = longint'(env.dies[d].arr_until) + longint'(off) - longint'(lat);
      while (longint'(env.dies[d].now) < at) env.wait_cycles(1);
      r = env.new_read(d, 51, i % CFG.pages_per_block, full_mask(), T_MIN);
      env.fw.post(r, 2);
      env.fw.wait_idle(200000, $sformatf("after race round %0d (offset %0d)", i, off));
      if (r.done && p.done && r.completed_cycle < p.completed_cycle) landed++;
      check_own_status(p, d, i);
      if (env.dies[d].suspended)
        idn_dv_log::error($sformatf("suspend_race: round %0d: die %0d left suspended", i, d));
    end
    if (env.dies[d].n_resume != env.dies[d].n_suspend)
      idn_dv_log::error($sformatf(
                        "suspend_race: die %0d took %0d suspends and %0d resumes",
                        d,
                        env.dies[d].n_suspend,
                        env.dies[d].n_resume
                        ));
    idn_dv_log::info($sformatf(
                     "suspend_race: %0d rounds, %0d suspends (%0d ignored), %0d reads done first",
                     rounds,
                     env.dies[d].n_suspend,
                     env.dies[d].n_suspend_idle,
                     landed
                     ));
    if (env.dies[d].n_suspend == 0)
      idn_dv_log::error("suspend_race: no read suspended a program: the race was not reached");
  endtask
endclass
