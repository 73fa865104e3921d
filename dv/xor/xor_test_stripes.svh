// xor_test_stripes: random stripes on every stripe id at once, each id used again after
// its read-out (open, close, read-out, free, open again): random numbers of data pages
// (one full stripe of dies - 1 pages per id in the first round), metadata from the slot or
// from the encode job per page, sectors in random order, taps of the pages interleaved
// with random gaps and with a page outside every stripe tapped alongside, the close before
// or after the pages, random backpressure on responses and on the buffer port, random
// buffer read latency. Every parity read-out is checked word by word.
class xor_test_stripes extends xor_test_base;
  int unsigned rounds = 3;

  int unsigned live;  // stripes still running (a class member: the forks decrement it)

  function new(xor_env env_i);
    super.new(env_i, "stripes");
    void'($value$plusargs("XOR_ROUNDS=%d", rounds));
  endfunction

  virtual task body();
    for (int unsigned r = 0; r < rounds; r++) begin
      env.rsp_ready_pct = 40 + $urandom % 61;
      env.buf_ready_pct = 40 + $urandom % 61;
      env.tap_gap_pct = $urandom % 60;
      env.buf_lat_max = 2 + $urandom % 8;
      live = NUM_STRIPES;
      for (int unsigned s = 0; s < NUM_STRIPES; s++) begin
        fork
          automatic int unsigned sid = s;
          automatic int unsigned rr = r;
          begin
            xor_page pages[$];
            xor_page par;
            int unsigned n;
            int unsigned batch;
            n = (rr == 0 && sid == 0) ? NUM_DIES - 1 : 1 + $urandom % (NUM_DIES - 1);
            batch = NUM_FRAMES / (NUM_STRIPES + 1);
            if (batch < 1) batch = 1;
            batch = 1 + $urandom % batch;
            run_stripe(sid, n, batch, ($urandom % 2) == 1, pages, par);
            live--;
          end
        join_none
      end
      // The environment's processes are children too: count the stripes, not the forks.
      wait (live == 0);
      env.wait_cycles(20);
      env.check_levels($sformatf("after round %0d", r));
    end
  endtask
endclass
