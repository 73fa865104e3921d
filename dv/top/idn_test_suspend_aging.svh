// idn_test_suspend_aging: reads cannot livelock a program. (a) A program with a long tPROG
// on one die while a stream of reads to another block of the die keeps two reads
// outstanding: the program must complete while the stream still runs, accept at most
// suspend_max suspends (reset value), and run at least resume_min cycles (reset value)
// after each resume before the next suspend. (b) Aging: with the stream running, a program
// posted to the same die must reach the die after at most read_pass_max younger reads
// (reset value; the two reads already posted before it are not counted), and complete.
class idn_test_suspend_aging extends idn_test_base;
  bit          stream_on;
  int unsigned stream_posted;
  int unsigned stream_done;
  idn_cmd      stream        [$];

  function new(idn_env env_i);
    super.new(env_i, "suspend_aging");
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.suspend_en = 1;
    env.set_suspend_opcodes(8'h61, 8'hD2);
    env.set_die_times(300, 20000, 30000);
    env.max_cycles = 1500000;
    drain_cycles   = 800000;
  endfunction

  task run_stream(int unsigned d);
    while (stream_on) begin
      int unsigned out;
      out = 0;
      foreach (stream[i]) if (!stream[i].done) out++;
      if (out < 2) begin
        idn_cmd r;
        r = env.new_read(d, 61, stream_posted % 4, full_mask(), T_MIN);
        stream.push_back(r);
        env.fw.post(r, stream_posted % 2);
        stream_posted++;
      end else begin
        env.wait_cycles(8);
      end
    end
  endtask

  function int unsigned reads_done();
    int unsigned n;
    n = 0;
    foreach (stream[i]) if (stream[i].done) n++;
    return n;
  endfunction

  virtual task body();
    int unsigned d;
    idn_cmd p;
    idn_cmd q;
    d = 2 % NUM_DIES;
    for (int unsigned pg = 0; pg < 4; pg++) env.preload_page(d, 61, pg, T_MIN);
    // (a) a program under a stream of reads.
    p = env.new_program(d, 60, 0, T_MIN);
    env.fw.post(p, 3);
    while (env.dies[d].arr_op != idn_nand_die::ARR_PROG) env.wait_cycles(1);
    stream_on = 1;
    fork
      run_stream(d);
    join_none
    env.fw.wait_cmd(p, 600000);
    idn_dv_log::info($sformatf(
                     "suspend_aging: program done after %0d stream reads, %0d suspends",
                     reads_done(),
                     (env.dies[d].op_suspends > env.dies[d].max_op_suspends) ?
                         env.dies[d].op_suspends : env.dies[d].max_op_suspends
                     ));
    if (reads_done() == 0)
      idn_dv_log::error("suspend_aging: the read stream did not run beside the program");
    if (env.dies[d].max_op_suspends > RST_SUSPEND_MAX)
      idn_dv_log::error($sformatf(
                        "suspend_aging: a program accepted %0d suspends, suspend_max %0d",
                        env.dies[d].max_op_suspends,
                        RST_SUSPEND_MAX
                        ));
    if (env.dies[d].min_resume_gap < RST_RESUME_MIN)
      idn_dv_log::error($sformatf(
                        "suspend_aging: suspended %0d cycles after a resume, resume_min %0d",
                        env.dies[d].min_resume_gap,
                        RST_RESUME_MIN
                        ));
    // (b) aging of a queued program behind the stream.
    begin
      int unsigned at_post;
      int unsigned n_before;
      int unsigned passed;
      int unsigned owed;
      int unsigned n;
      n_before = env.dies[d].n_prog;
      owed = 0;
      foreach (stream[i]) if (!stream[i].done) owed++;
      at_post = env.dies[d].n_read;
      q = env.new_program(d, 60, 1, T_MIN);
      env.fw.post(q, 3);
      n = 0;
      while (env.dies[d].n_prog == n_before && n < 600000) begin
        env.wait_cycles(1);
        n++;
      end
      passed = env.dies[d].n_read - at_post;
      passed = (passed > owed) ? passed - owed : 0;
      idn_dv_log::info($sformatf("suspend_aging: %0d younger reads passed the program", passed));
      if (env.dies[d].n_prog == n_before)
        idn_dv_log::error("suspend_aging: the queued program never reached the die");
      else if (passed > RST_READ_PASS_MAX)
        idn_dv_log::error($sformatf(
                          "suspend_aging: %0d younger reads passed a program, read_pass_max %0d",
                          passed,
                          RST_READ_PASS_MAX
                          ));
    end
    env.fw.wait_cmd(q, 600000);
    stream_on = 0;
  endtask
endclass
