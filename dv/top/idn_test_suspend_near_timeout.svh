// idn_test_suspend_near_timeout: a read that suspends a long program, and a second read of
// the same die that reaches the die context's preempt slot while the program's poll
// time-out is being decided, with the suspend limits holding it off. tPROG is 30,000
// cycles and REG_TIMEOUT_PROG 3,000, so every program times out. With R/B wired the poll
// waits off the bus and a read that arrives suspends the program at once, unless a resume
// came less than resume_min cycles ago: each round posts a first read that suspends the
// program (it runs under it, then the program resumes), and SUSPEND_CTRL.resume_min is
// 3,000 cycles, past the busy time left after the resume, so the second read waits in the
// preempt slot until the time-out. On R/B the time-out is decided by one status read (70h)
// when the count runs out: the cover probe's window (32 cycles before the time-out) is
// that status read. Each round's program is posted on the same phase of the channel's
// 256-cycle time-out prescaler (a multiple of 256 cycles after the first round's), so the
// time-out falls on the same cycle of every round. A first round without a second read
// measures the cycles from the first read's post to its suspend at the die (the latency
// to the preempt slot: a read that waits at an idle die adds the read merge window) and
// from the expected time-out (the busy time left at the suspend, counted from the resume)
// to that status read at the die; later rounds post the second read so that it arrives X
// cycles after the status read starts, X from x_lo to x_hi by x_step, one per round. Each
// round: the program completes TIMEOUT, both reads SUCCESS with the reference model's
// data (a read that meets the time-out stays in the preempt slot and runs after the die's
// reset as a normal read), one suspend and one reset of the die, the reset within a tick
// and a half of the first round's (the second read must not move the time-out). Then,
// with tPROG a third of the time-out, the die programs and reads back a page; the base
// checks that no tag or frame is left. The cover point is counted by the probe bound into
// the die context (never sampled here); the test fails when the probe counted no event.
class idn_test_suspend_near_timeout extends idn_test_base;
  int unsigned tmo = 3000;
  int unsigned n_round;  // rounds run: the program's page
  int x_lo = -8;
  int x_hi = 40;
  int unsigned x_step = 8;
  int unsigned resume_min = 3000;  // SUSPEND_CTRL.resume_min of the rounds
  localparam int unsigned TICK = 256;  // cycles of the time-out prescaler
  longint unsigned phase_ref;  // cycle of the first round's program post
  int unsigned first_at = 1500;  // cycles from the program's start to the first read's post
  longint rst_delay;  // cycles from the expected time-out to the die's reset
  longint stat_delay;  // cycles from the expected time-out to the status read before it
  longint susp_lat;  // cycles from a read's post to its suspend at the die
  bit phase_set;

  function new(idn_env env_i);
    super.new(env_i, "suspend_near_timeout");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_suspend_near_timeout t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    // The sweep's range can be narrowed for a traced look at a few rounds.
    void'($value$plusargs("SNT_X_LO=%d", x_lo));
    void'($value$plusargs("SNT_X_HI=%d", x_hi));
    env.fw.suspend_en = 1;
    env.set_suspend_opcodes(8'h61, 8'hD2);
    env.set_die_times(300, 30000, 40000);
    env.fw.timeout_prog = tmo;
    env.max_cycles = 3000000;
    // Fixed host latency: the read's arrival at the die context follows its post closely.
    env.axi.ar_ready_pct = 100;
    env.axi.r_valid_pct = 100;
    env.axi.lat_min = 20;
    env.axi.lat_max = 20;
  endfunction

  // Cycles from a read's post to its read command at an idle die of the test.
  task measure_latency(int unsigned d, output int unsigned lat);
    int unsigned n_before;
    longint unsigned t0;
    n_before = env.dies[d].n_read;
    env.preload_page(d, 57, 0, T_MIN);
    t0 = env.cycle;
    env.fw.post(env.new_read(d, 57, 0, full_mask(), T_MIN), 0);
    while (env.dies[d].n_read == n_before && env.cycle - t0 < 100000) env.wait_cycles(1);
    lat = int'(env.cycle - t0);
    env.fw.wait_idle(100000, "after the latency read");
  endtask

  // Waits for the die's suspend (resume = 0) or resume (resume = 1) count to pass n.
  task wait_die(int unsigned d, bit resume, int unsigned n, int unsigned i);
    int unsigned k;
    k = 0;
    while ((resume ? env.dies[d].n_resume : env.dies[d].n_suspend) == n && k < 200000) begin
      env.wait_cycles(1);
      k++;
    end
    if (k >= 200000)
      idn_dv_log::error(
          $sformatf(
          "suspend_near_timeout: round %0d: no %s at the die", i, resume ? "resume" : "suspend"));
  endtask

  // One round: a program that times out, a read that suspends it, and a read posted X
  // cycles from the time-out's expected cycle less the read's latency.
  task round(int unsigned d, int x, int unsigned lat, bit calib);
    idn_cmd p;
    idn_cmd r1;
    idn_cmd r2;
    int unsigned resets;
    int unsigned n0;
    int unsigned i;
    longint unsigned start;
    longint unsigned t_susp;
    longint unsigned t_res;
    longint signed t_post;
    longint signed t_est;
    longint unsigned t_rst;
    longint unsigned t_stat;
    longint unsigned t_post1;
    int unsigned polls;
    int unsigned susp0;
    longint signed tol;  // a tick and a half
    tol = longint'(3 * TICK / 2);
    i = n_round++;
    r2 = null;
    resets = env.dies[d].n_reset;
    env.preload_page(d, 57, 1 + i % 4, T_MIN);
    env.preload_page(d, 58, i % 4, T_MIN);
    p = env.new_program(d, 40 + i / 64, i % 64, T_MIN);
    p.expect_timeout_or_ok = 1;
    // The program goes on the first round's phase of the time-out prescaler.
    if (!phase_set) begin
      phase_ref = env.cycle;
      phase_set = 1;
    end
    while ((env.cycle - phase_ref) % TICK != 0) env.wait_cycles(1);
    env.fw.post(p, 1);
    // tPROG is ten times the time-out: the recovery chapter's outcome is TIMEOUT only.
    p.st_allowed.delete();
    p.st_allowed.push_back(ST_TIMEOUT);
    n0 = 0;
    while (env.dies[d].arr_op != idn_nand_die::ARR_PROG && n0 < 200000) begin
      env.wait_cycles(1);
      n0++;
    end
    start = env.cycle;
    while (env.cycle < start + first_at - lat) env.wait_cycles(1);
    susp0 = env.dies[d].n_suspend;
    n0 = susp0;
    r1 = env.new_read(d, 58, i % 4, full_mask(), T_MIN);
    t_post1 = env.cycle;
    env.fw.post(r1, 2);
    wait_die(d, 0, n0, i);
    t_susp = env.cycle;
    if (calib) susp_lat = longint'(t_susp) - longint'(t_post1);
    n0 = env.dies[d].n_resume;
    wait_die(d, 1, n0, i);
    t_res  = env.cycle;
    polls  = env.dies[d].n_status_polls;
    // The busy time left when the suspend was taken runs from the resume; the die sees the
    // status read before the time-out stat_delay cycles after that and the reset rst_delay
    // cycles after it (measured in the first round, without a second read).
    t_est  = longint'(t_res) + longint'(tmo) - (longint'(t_susp) - longint'(start));
    t_post = t_est + stat_delay + longint'(x) - susp_lat;
    t_rst  = 0;
    t_stat = 0;
    while (t_rst == 0 && env.cycle < t_res + 100000) begin
      if (t_stat == 0 && env.dies[d].n_status_polls != polls) t_stat = env.cycle;
      if (env.dies[d].n_reset != resets) t_rst = env.cycle;
      if (!calib && r2 == null && longint'(env.cycle) >= t_post) begin
        r2 = env.new_read(d, 57, 1 + i % 4, full_mask(), T_MIN);
        env.fw.post(r2, 3);
      end
      env.wait_cycles(1);
    end
    if (!calib && r2 == null) begin
      // Not posted before the reset (a later round's timing): it runs after the reset.
      r2 = env.new_read(d, 57, 1 + i % 4, full_mask(), T_MIN);
      env.fw.post(r2, 3);
    end
    if (calib) begin
      rst_delay  = longint'(t_rst) - t_est;
      stat_delay = longint'(t_stat) - t_est;
    end
    // The second read waits: one suspend in the round, and the time-out where it was.
    if (env.dies[d].n_suspend != susp0 + 1)
      idn_dv_log::error($sformatf(
                        "suspend_near_timeout: round %0d: %0d suspends, expected one",
                        i,
                        env.dies[d].n_suspend - susp0
                        ));
    if (!calib && (longint'(t_rst) - t_est > rst_delay + tol ||
                   longint'(t_rst) - t_est < rst_delay - tol))
      idn_dv_log::error($sformatf(
                        "suspend_near_timeout: round %0d: reset at %0d, first round %0d",
                        i,
                        longint'(t_rst) - t_est,
                        rst_delay
                        ));
    env.fw.wait_idle(300000, $sformatf("after round %0d (offset %0d)", i, x));
    if (!p.done || p.cpl.status != ST_TIMEOUT)
      idn_dv_log::error($sformatf(
                        "suspend_near_timeout: round %0d: program done %0d status %h, not TIMEOUT",
                        i,
                        p.done,
                        p.cpl.status
                        ));
    if (!r1.done || r1.cpl.status != ST_SUCCESS)
      idn_dv_log::error(
          $sformatf(
          "suspend_near_timeout: round %0d: first read status %h, not SUCCESS", i, r1.cpl.status));
    if (!calib && (!r2.done || r2.cpl.status != ST_SUCCESS))
      idn_dv_log::error(
          $sformatf(
          "suspend_near_timeout: round %0d: second read status %h, not SUCCESS", i, r2.cpl.status));
    if (env.dies[d].n_reset != resets + 1)
      idn_dv_log::error($sformatf(
                        "suspend_near_timeout: round %0d: %0d resets of the die, expected one",
                        i,
                        env.dies[d].n_reset - resets
                        ));
    idn_dv_log::info($sformatf(
                     {
                       "suspend_near_timeout: round %0d offset %0d: reset at %0d,",
                       " %s %0d, %s %0d, %s %0d"
                     },
                     i,
                     x,
                     longint'(t_rst) - t_est,
                     "status read at",
                     longint'(t_stat) - t_est,
                     "second read posted at",
                     t_post - t_est,
                     "probe count",
                     idn_dv_cfg_pkg::cov_hits[idn_dv_cfg_pkg::COV_SUSP_TIMEOUT]
                     ));
  endtask

  virtual task body();
    int unsigned d;
    int unsigned lat;
    int unsigned hits0;
    int unsigned hits;
    int unsigned susp0;
    d = (DIES_PER_CH + 1) % NUM_DIES;
    // Suspend limits: four suspends (reset value), resume_min past the time-out.
    env.apb.write(REG_SUSPEND_CTRL, (resume_min << 16) | 4);
    measure_latency(d, lat);
    hits0 = idn_dv_cfg_pkg::cov_hits[idn_dv_cfg_pkg::COV_SUSP_TIMEOUT];
    susp0 = env.dies[d].n_suspend;
    round(d, 0, lat, 1);
    for (int x = x_lo; x <= x_hi; x += int'(x_step)) round(d, x, lat, 0);
    hits = idn_dv_cfg_pkg::cov_hits[idn_dv_cfg_pkg::COV_SUSP_TIMEOUT] - hits0;
    // The die serves a program and a read of it once the programs no longer time out.
    env.apb.write(REG_SUSPEND_CTRL, (32'd2000 << 16) | 4);
    env.set_die_times(300, tmo / 3, 40000);
    begin
      idn_cmd w;
      w = env.new_program(d, 59, 0, T_MIN);
      env.fw.post(w, 1);
      env.fw.wait_idle(100000, "after the program past the rounds");
      env.fw.post(env.new_read(d, 59, 0, full_mask(), T_MIN), 2);
      env.fw.wait_idle(100000, "after the read past the rounds");
    end
    idn_dv_log::info($sformatf(
                     {
                       "suspend_near_timeout: %0d rounds, latency %0d (%0d to a suspend),",
                       " %0d suspends, %0d %s"
                     },
                     n_round,
                     lat,
                     susp_lat,
                     env.dies[d].n_suspend - susp0,
                     hits,
                     "suspend_near_timeout probe events"
                     ));
    if (hits == 0)
      idn_dv_log::error(
          "suspend_near_timeout: no read reached the preempt slot near a time-out (probe count 0)");
  endtask
endclass
