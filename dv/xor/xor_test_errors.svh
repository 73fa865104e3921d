// xor_test_errors: the accounting rules and causes of the specification ("Unit idn_xor",
// commands and responses): a die added twice (XE_DUP_DIE), more pages than dies - 1 or
// than the close's count (XE_COUNT at the add), more pages added than the close counts and
// a parity die that is a data die (XE_COUNT and XE_DUP_DIE at the close, the stripe freed),
// a page ended with keep = 0 (XE_BROKEN, the accumulator cleared: the next stripe on the
// id reads out only its own data), taps of a frame before its add and after its end
// (ignored), and a drop while a page is still bound (XRSP_DROP only after the page ends, no
// XRSP_READY for the waiting close). After each case the levels match the model and the
// stripe id works again.
class xor_test_errors extends xor_test_base;
  function new(xor_env env_i);
    super.new(env_i, "errors");
  endfunction

  // A stripe of one page on id s, read out and checked (the id works).
  task one_good(int unsigned s);
    xor_page pages[$];
    xor_page par;
    run_stripe(s, 1 + (($urandom % 2) == 1), 1, 1, pages, par);
  endtask

  task expect_add(int unsigned s, int unsigned die, int unsigned frame, xor_cause_e want,
                  string what);
    xor_cause_e c;
    env.add(s, die, frame, c);
    if (c != want)
      xor_log::error($sformatf(
                     "%s: %s: the model expects %s, not %s", name, what, c.name(), want.name()));
  endtask

  virtual task body();
    int unsigned s;
    int unsigned dies[$];
    int unsigned f0;
    int unsigned f1;
    int unsigned id;
    int unsigned lat;
    s = 0;
    pick_dies(NUM_DIES - 1, dies);
    alloc_frame(f0);
    alloc_frame(f1);
    // A die added twice; taps of the refused frame and of an ended frame are ignored.
    begin
      xor_page a;
      xor_page b;
      xor_page late;
      xor_page q[$];
      a = new(dies[0], 0);
      a.frame = f0;
      b = new(dies[0], 1);
      b.frame = f1;
      expect_add(s, dies[0], f0, XE_NONE, "first page");
      expect_add(s, dies[0], f1, XE_DUP_DIE, "the same die again");
      q = '{a, b};
      env.queue_taps(q);
      env.drain_taps();
      env.add_end(s, f0, 1);
      late = new(dies[1], 0);
      late.frame = f0;
      q = '{late};
      env.queue_taps(q);
      env.drain_taps();
      env.close(s, dies[1], 1, id);
      env.wait_resolved(id, 20000, "close after a refused add");
      env.parity(s, f1, lat);
      env.check_levels("after the read-out");
    end
    // More pages than dies - 1 (one frame, each page ended before the next).
    for (int unsigned i = 0; i < NUM_DIES - 1; i++) begin
      expect_add(s, dies[i], f0, XE_NONE, "page of a full stripe");
      env.add_end(s, f0, 1);
    end
    expect_add(s, dies[NUM_DIES-1], f0, XE_COUNT, "a page past dies - 1");
    env.close(s, dies[NUM_DIES-1], NUM_DIES - 1, id);
    env.wait_resolved(id, 20000, "close of a full stripe");
    env.parity(s, f1, lat);
    // More pages than the close's count, at the add.
    env.close(s, dies[2], 1, id);
    expect_add(s, dies[0], f0, XE_NONE, "the counted page");
    expect_add(s, dies[1], f1, XE_COUNT, "a page past the close's count");
    env.add_end(s, f0, 1);
    env.wait_resolved(id, 20000, "close with one page");
    env.parity(s, f1, lat);
    // More pages added than the close counts, at the close: freed.
    expect_add(s, dies[0], f0, XE_NONE, "page 1 of 2");
    expect_add(s, dies[1], f1, XE_NONE, "page 2 of 2");
    env.add_end(s, f0, 1);
    env.add_end(s, f1, 1);
    env.close(s, dies[2], 1, id);
    env.wait_resolved(id, 20000, "close counting fewer pages than added");
    env.wait_cycles(10);
    env.check_levels("after XE_COUNT at the close");
    one_good(s);
    // The parity die is a data die: freed.
    expect_add(s, dies[0], f0, XE_NONE, "page of die 0");
    env.add_end(s, f0, 1);
    env.close(s, dies[0], 1, id);
    env.wait_resolved(id, 20000, "close naming a data die as parity die");
    env.wait_cycles(10);
    env.check_levels("after XE_DUP_DIE at the close");
    one_good(s);
    // A page stopped after its data: broken; the next stripe reads out only its own data.
    begin
      xor_page a;
      xor_page q [$];
      a = new(dies[0], (($urandom % 2) == 1));
      a.frame = f0;
      expect_add(s, dies[0], f0, XE_NONE, "page to be stopped");
      q = '{a};
      env.queue_taps(q);
      env.drain_taps();
      env.add_end(s, f0, 0);
      env.wait_cycles(5);
      env.check_levels("after a page ended with keep = 0");
      env.close(s, dies[1], 1, id);
      env.wait_resolved(id, 20000, "close of a broken stripe");
      env.wait_cycles(10);
      env.check_levels("after XE_BROKEN");
      one_good(s);
    end
    // A drop while a page is bound: no response until the page ends.
    begin
      xor_cmd_t c;
      longint unsigned at;
      expect_add(s, dies[0], f0, XE_NONE, "page of a stripe to be dropped");
      env.close(s, dies[1], 2, id);
      env.exp_q.delete(env.exp_q.size() - 1);  // the close waits and ends with the drop
      c = env.mk(XCMD_DROP, s);
      env.send(c, at);
      env.wait_cycles(200);
      env.add_end(s, f0, 0);
      env.model.drop(s);
      id = env.expect_rsp(env.exp_of(XRSP_DROP, s, 32'(c.tag)), at);
      env.wait_resolved(id, 20000, "drop after the page ended");
      env.wait_cycles(10);
      env.check_levels("after XRSP_DROP");
      one_good(s);
    end
    free_frame(f0);
    free_frame(f1);
  endtask
endclass
