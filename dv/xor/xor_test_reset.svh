// xor_test_reset: reset of the unit under traffic: while pages of every stripe id are
// being tapped, and while a parity read-out runs. After
// each reset the unit clears its accumulators (init_done_o within its figure, no command
// taken before), every level output is low, no write lands from the work in flight, and
// the next stripes on every id read out only their own data.
class xor_test_reset extends xor_test_base;
  int unsigned live;  // stripes still running (a class member: the forks decrement it)

  function new(xor_env env_i);
    super.new(env_i, "reset");
  endfunction

  task good_round();
    live = NUM_STRIPES;
    for (int unsigned s = 0; s < NUM_STRIPES; s++) begin
      fork
        automatic int unsigned sid = s;
        begin
          xor_page pages[$];
          xor_page par;
          run_stripe(sid, 1 + $urandom % 3, 1, 0, pages, par);
          live--;
        end
      join_none
    end
    // The environment's processes are children too: count the stripes, not the forks.
    wait (live == 0);
  endtask

  virtual task body();
    // Taps in progress on every id.
    for (int unsigned s = 0; s < NUM_STRIPES; s++) begin
      xor_page p;
      xor_page q[$];
      xor_cause_e c;
      p = new(s % NUM_DIES, (($urandom % 2) == 1));
      alloc_frame(p.frame);
      env.add(s, p.die, p.frame, c);
      q = '{p};
      env.queue_taps(q);
    end
    env.wait_cycles(30 + $urandom % 100);
    reset_unit();
    good_round();
    // A parity read-out in progress.
    begin
      xor_page p;
      xor_page q[$];
      xor_cause_e c;
      xor_cmd_t cmd;
      longint unsigned at;
      int unsigned id;
      int unsigned f;
      p = new(1, 0);
      alloc_frame(p.frame);
      env.add(0, p.die, p.frame, c);
      q = '{p};
      env.queue_taps(q);
      env.drain_taps();
      env.add_end(0, p.frame, 1);
      env.close(0, 2, 1, id);
      env.wait_resolved(id, 20000, "close before the read-out");
      alloc_frame(f);
      // The read-out may write these slots until the reset (values not checked); after
      // the reset no write may land.
      for (int unsigned k = 0; k < n_sectors; k++) env.allow_slot(slot_of(f, k));
      env.buf_ready_pct = 30;
      cmd = env.mk(XCMD_PARITY, 0);
      cmd.frame = ($bits(cmd.frame))'(f);
      env.send(cmd, at);
      env.wait_cycles(PAGE_SECTORS * XW / 4);
      reset_unit();
      env.buf_ready_pct = 75;
    end
    good_round();
    xor_log::info("reset: resets during taps and during a read-out done");
  endtask
endclass
