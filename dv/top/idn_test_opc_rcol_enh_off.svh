// idn_test_opc_rcol_enh_off: one-plane reads with Change Read Column Enhanced not valid in
// the opcode table (a part without the command). Bring-up writes OPC_CHG_RCOL_ENH = 006h,
// OPC_READ_2PLANE = 032h, OPC_READ_CACHE_SEQ = 031h and OPC_READ_CACHE_END = 03Fh (valid
// clear) with the other opcode entries; pages are programmed through the block. Phase 1:
// eight reads posted alone, each waited for (every die, planes 0 and 1, t from t_min to
// t_max, full and partial masks, gaps included), then a burst to one die of reads of both
// planes of four pages (the pairs a two-plane read would take). Phase 2, with the cache read
// entries written valid again (031h and 03Fh with the valid bit; 06h and 32h still not
// valid): sequential pages of one block, one block's pages in random order, pages
// alternating planes (each continuation in the other plane than its predecessor) and both
// planes of four pages, each on a die of its own, posted together. Every sector of a read
// carries 0 to t random bit errors (its first one exactly t). Every read must complete
// SUCCESS (the model predicts it; the scoreboard checks every byte), and the die models
// must see no 06h and no 32h command cycle in the whole test, nor 31h or 3Fh in phase 1:
// the die models refuse each of them as an ONFI rule error while its entry is not valid.
// In phase 2 the one-plane sequences must chain: the die of the sequential pages sees 31h
// and 3Fh, the die of the random order a random cache read (00h-address-31h).
class idn_test_opc_rcol_enh_off extends idn_test_opc_base;
  localparam int unsigned PAGES = 6;

  function new(idn_env env_i);
    super.new(env_i, "opc_rcol_enh_off");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_opc_rcol_enh_off t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    // tR well above a page's data out, so a continuation is in the slot at the end of its
    // predecessor's tR (as in the cache read tests).
    env.set_die_times(2000, 900, 1500);
    foreach (env.dies[i]) env.dies[i].t_rcbsy = 30;
    env.max_cycles = 1500000;
    env.fw.opc_entries[OPC_CHG_RCOL_ENH] = 32'h006;
    env.fw.opc_entries[OPC_READ_2PLANE] = 32'h032;
    env.fw.opc_entries[OPC_READ_CACHE_SEQ] = 32'h031;
    env.fw.opc_entries[OPC_READ_CACHE_END] = 32'h03F;
  endfunction

  // Masks of the reads posted alone: full, halves, alternate sectors (gaps), one sector,
  // the middle sectors.
  function void mask_list(ref int unsigned masks[$]);
    int unsigned full;
    int unsigned half;
    full = full_mask();
    half = (1 << (PAGE_SECTORS / 2)) - 1;
    masks = '{
        full,
        half,
        full & 32'h5555_5555,
        1 << (PAGE_SECTORS - 1),
        full & ~1 & ~(1 << (PAGE_SECTORS - 1)),
        full & ~half,
        full & 32'hAAAA_AAAA,
        2
    };
  endfunction

  virtual task body();
    int unsigned ts[$];
    int unsigned masks[$];
    int unsigned order[$];
    int unsigned pair_die;
    int unsigned seq_die;
    int unsigned rnd_die;
    int unsigned alt_die;
    int unsigned two_die;
    int unsigned t_of[NUM_DIES];
    int unsigned n_seq;
    int unsigned n_end;
    idn_cmd c;
    t_list(ts);
    mask_list(masks);
    foreach (t_of[d]) t_of[d] = ts[d%ts.size()];
    pair_die = 1 % NUM_DIES;
    seq_die = 0;
    rnd_die = 2 % NUM_DIES;
    alt_die = 3 % NUM_DIES;
    two_die = 1 % NUM_DIES;
    order = '{5, 1, 3, 0, 4, 2};
    mark_cmds();
    // Pages of both phases, programmed through the block.
    for (int unsigned i = 0; i < 8; i++)
      post_program(i % NUM_DIES, 50 + 2 * (i / NUM_DIES) + (i % 2), i, ts[i%ts.size()], c);
    for (int unsigned p = 0; p < 4; p++) begin
      post_program(pair_die, 60, p, t_of[pair_die], c);
      post_program(pair_die, 61, p, t_of[pair_die], c);
    end
    for (int unsigned p = 0; p < PAGES; p++) begin
      post_program(seq_die, 70, p, t_of[seq_die], c);
      post_program(rnd_die, 72, p, t_of[rnd_die], c);
      post_program(alt_die, 74 + (p & 1), p, t_of[alt_die], c);
    end
    for (int unsigned p = 0; p < 4; p++) begin
      post_program(two_die, 76, p, t_of[two_die], c);
      post_program(two_die, 77, p, t_of[two_die], c);
    end
    ring_all();
    env.fw.wait_idle(drain_cycles, "after the programs");

    // Phase 1: reads posted alone, then both planes of four pages on one die.
    for (int unsigned i = 0; i < 8; i++) begin
      post_read(i % NUM_DIES, 50 + 2 * (i / NUM_DIES) + (i % 2), i, masks[i], ts[i%ts.size()],
                i % 4, 1);
      env.fw.wait_idle(drain_cycles, "after a read posted alone");
    end
    for (int unsigned p = 0; p < 4; p++) begin
      int unsigned m;
      m = (p == 1) ? masks[2] : (p == 3) ? masks[1] : full_mask();
      post_read(pair_die, 60, p, m, t_of[pair_die], 0, 0);
      post_read(pair_die, 61, p, m, t_of[pair_die], 0, 0);
    end
    ring_all();
    env.fw.wait_idle(drain_cycles, "after the plane pairs");
    expect_no_cmd(8'h31, "with OPC_READ_CACHE_SEQ not valid");
    expect_no_cmd(8'h3F, "with OPC_READ_CACHE_END not valid");

    // Phase 2: cache read entries valid again (the block idle), 06h and 32h still not.
    env.apb.write(REG_OPCODE + 12'(4 * OPC_READ_CACHE_SEQ), 32'h131);
    env.apb.write(REG_OPCODE + 12'(4 * OPC_READ_CACHE_END), 32'h13F);
    for (int unsigned p = 0; p < PAGES; p++) begin
      post_read(seq_die, 70, p, (p == 2) ? masks[2] : full_mask(), t_of[seq_die], 0, 0);
      post_read(rnd_die, 72, order[p], (p == 3) ? masks[4] : full_mask(), t_of[rnd_die], 1, 0);
      post_read(alt_die, 74 + (p & 1), p, (p == 1) ? masks[5] : full_mask(), t_of[alt_die], 2, 0);
    end
    for (int unsigned p = 0; p < 4; p++) begin
      post_read(two_die, 76, p, full_mask(), t_of[two_die], 3, 0);
      post_read(two_die, 77, p, full_mask(), t_of[two_die], 3, 0);
    end
    ring_all();
    env.fw.wait_idle(drain_cycles, "after the cache read sequences");
    expect_reads_success("with OPC_CHG_RCOL_ENH not valid");
    expect_no_cmd(8'h06, "with OPC_CHG_RCOL_ENH not valid");
    expect_no_cmd(8'h32, "with OPC_READ_2PLANE not valid");
    n_seq = env.dies[seq_die].count_cmd(8'h31, cmd_mark[seq_die]);
    n_end = env.dies[seq_die].count_cmd(8'h3F, cmd_mark[seq_die]);
    idn_dv_log::info($sformatf(
                     {
                       "%s: phase 2: die %0d %0d 31h %0d 3Fh; die %0d %0d random cache reads; ",
                       "die %0d %0d plane-switching cache reads; die %0d %0d two-plane reads"
                     },
                     name,
                     seq_die,
                     n_seq,
                     n_end,
                     rnd_die,
                     env.dies[rnd_die].n_cache_random,
                     alt_die,
                     env.dies[alt_die].n_cache_plane_switch,
                     two_die,
                     env.dies[two_die].n_read_2plane
                     ));
    // The one-plane sequences of phase 2 chain as cache reads (channel sequencer, "Cache
    // sequences": 31h and 3Fh valid, each continuation in its predecessor's plane).
    if (n_seq == 0 || n_end == 0)
      idn_dv_log::error($sformatf(
                        "%s: die %0d saw %0d 31h and %0d 3Fh for its sequential pages",
                        name,
                        seq_die,
                        n_seq,
                        n_end
                        ));
    if (env.dies[rnd_die].n_cache_random == 0)
      idn_dv_log::error(
          $sformatf(
          "%s: die %0d saw no random cache read (00h-address-31h) in one plane", name, rnd_die));
    check_opc_copy();
  endtask
endclass
