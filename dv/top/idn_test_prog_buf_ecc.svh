// idn_test_prog_buf_ecc: a program whose buffer sector gets a double-bit error between its
// DMA-in and its data-in (the interfaces chapter, NST_BUF_ECC: no confirm, FFh to the die,
// ST_BUF_ECC). Each round arms two flipped bits in one data word of one sector of the
// program's slot at that sector's encode response (idn_dv_rel_probe, idn_dv_buf_flip), with
// a plain program on another die of the channel posted just before it, and checks: the
// completion ST_BUF_ECC (reference model), the die took no confirm and got a reset that
// found the data-in open (the page not programmed, compared on the die by the scoreboard),
// ERR_BUF_ECC in REG_ERR_CAUSE, the other die's program untouched by the reset, every frame
// back in the free list and no tag busy; then a read of the page returns it erased, a new
// program of the same page succeeds (its page compared on the die) and reads back.
class idn_test_prog_buf_ecc extends idn_test_base;
  int unsigned rounds = 3;

  function new(idn_env env_i);
    super.new(env_i, "prog_buf_ecc");
  endfunction

  virtual function void setup();
    super.setup();
    void'($value$plusargs("BUF_ECC_ROUNDS=%d", rounds));
  endfunction

  // Reads REG_ERR_CAUSE until the bit is set (bounded), then clears it.
  task wait_cause(int unsigned bitn, int unsigned bound, output bit seen);
    logic [31:0] v;
    int unsigned n;
    n = 0;
    v = 0;
    env.apb.read(REG_ERR_CAUSE, v);
    while (!v[bitn] && n < bound) begin
      env.wait_cycles(200);
      env.apb.read(REG_ERR_CAUSE, v);
      n += 200;
    end
    seen = v[bitn];
    if (seen) env.apb.write(REG_ERR_CAUSE, 1 << bitn);
  endtask

  task one_round(int unsigned k);
    int unsigned d;
    int unsigned other;
    int unsigned blk;
    int unsigned pg;
    int unsigned row;
    int unsigned t;
    int unsigned s;
    int unsigned n_prog0;
    int unsigned n_din0;
    int unsigned n_abort0;
    int unsigned n_rst_other0;
    int unsigned flips0;
    bit seen;
    idn_cmd p;
    idn_cmd q;
    idn_cmd c;
    d = (3 * k + 1) % NUM_DIES;
    other = (d / DIES_PER_CH) * DIES_PER_CH + (d + 1) % DIES_PER_CH;
    blk = 20 + 2 * k;
    pg = k % CFG.pages_per_block;
    row = idn_ref_model::row_of(blk, pg);
    t = (k % 3 == 0) ? T_MIN : ((k % 3 == 1) ? T_MAX : (T_MIN + T_MAX) / 2);
    s = $urandom % PAGE_SECTORS;
    n_prog0 = env.dies[d].n_prog;
    n_din0 = env.dies[d].n_din_reset;
    n_abort0 = env.dies[d].n_reset_abort;
    n_rst_other0 = env.dies[other].n_reset;
    flips0 = idn_dv_cfg_pkg::flips_done;
    // A plain program on another die of the channel, running while the victim is reset.
    if (other != d) begin
      q = env.new_program(other, blk + 1, pg, t);
      env.fw.post(q, 0);
    end
    p = env.new_program(d, blk, pg, t);
    p.buf_ecc_din = 1;
    p.note = "double-bit buffer error before data-in";
    env.fw.alloc_tag(p);
    p.auto_tag = 0;
    idn_dv_cfg_pkg::flip_tag    = p.tag;
    idn_dv_cfg_pkg::flip_sector = s;
    idn_dv_cfg_pkg::flip_bits   = 2;
    idn_dv_cfg_pkg::flip_word   = $urandom % (SECTOR_BYTES / idn_cfg_pkg::buf_word_bytes(CFG));
    idn_dv_cfg_pkg::flip_on_enc = 1;
    idn_dv_cfg_pkg::flip_armed  = 1;
    env.fw.post(p, 1);
    env.fw.wait_idle(400000, $sformatf("after the program with a buffer error, round %0d", k));
    idn_dv_cfg_pkg::flip_armed  = 0;
    idn_dv_cfg_pkg::flip_on_enc = 0;
    if (idn_dv_cfg_pkg::flips_done == flips0) begin
      idn_dv_log::error($sformatf(
                        "prog_buf_ecc: round %0d: no bit flipped (encode response of tag %0d %s",
                        k,
                        p.tag,
                        "sector, or the bank RAM, not found)"
                        ));
    end else begin
      env.cov.sample_event(idn_coverage::EV_BUF_FLIP_2);
    end
    if (!p.done)
      idn_dv_log::error($sformatf("prog_buf_ecc: round %0d: %s not completed", k, p.describe()));
    if (env.dies[d].n_prog != n_prog0)
      idn_dv_log::error($sformatf(
                        "prog_buf_ecc: round %0d: die %0d took %0d program confirms, expected none",
                        k,
                        d,
                        env.dies[d].n_prog - n_prog0
                        ));
    if (env.dies[d].n_din_reset != n_din0 + 1 || !env.dies[d].din_reset_rows.exists(row))
      idn_dv_log::error(
          $sformatf(
          "prog_buf_ecc: round %0d: die %0d got no reset with the data-in of row %h open", k, d, row
          ));
    if (env.dies[d].n_reset_abort != n_abort0)
      idn_dv_log::error(
          $sformatf("prog_buf_ecc: round %0d: the reset of die %0d ended an array operation", k, d
          ));
    if (other != d && env.dies[other].n_reset != n_rst_other0)
      idn_dv_log::error($sformatf(
                        "prog_buf_ecc: round %0d: die %0d (not the victim) was reset", k, other));
    wait_cause(ERR_BUF_ECC, 4000, seen);
    if (!seen) idn_dv_log::error($sformatf("prog_buf_ecc: round %0d: ERR_BUF_ECC not set", k));
    env.check_resources($sformatf("after the program with a buffer error, round %0d", k));
    // The page is erased: the read's prediction comes from the model's unchanged page.
    c = env.new_read(d, blk, pg, full_mask(), t);
    env.fw.post(c, 2);
    env.fw.wait_idle(200000, $sformatf("after the read of the unprogrammed page, round %0d", k));
    // The next program of the die, to the same page, works and reads back.
    c = env.new_program(d, blk, pg, t);
    env.fw.post(c, 3);
    env.fw.wait_idle(400000, $sformatf("after the second program, round %0d", k));
    if (env.dies[d].n_prog != n_prog0 + 1)
      idn_dv_log::error($sformatf("prog_buf_ecc: round %0d: the second program was not confirmed", k
                        ));
    c = env.new_read(d, blk, pg, full_mask(), t);
    env.fw.post(c, 0);
    env.fw.wait_idle(200000, $sformatf("after the read of the second program, round %0d", k));
    env.check_resources($sformatf("at the end of round %0d", k));
  endtask

  virtual task body();
    for (int unsigned k = 0; k < rounds; k++) one_round(k);
  endtask
endclass
