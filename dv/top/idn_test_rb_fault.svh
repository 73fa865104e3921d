// idn_test_rb_fault: the R/B cross-check (interface contract, "R/B cross-check") with R/B
// polling on, under traffic on every die. R/B of die HI (the first die) is held high
// (ready) from the start; R/B of die LO (the first die of the last channel, or die 1 with
// one channel) is held low from the moment its first array read runs. Reads, programs and
// erases go to every die in rounds; every command is checked against the reference model
// (status, data, per-plane results): on HI the status read at the first ready sample finds
// the die busy, on LO the status read before the time-out finds it ready, and either way
// the operation is then waited on by status polling and completes with the status it
// reads (never ST_TIMEOUT, never ST_UNCORRECTABLE for a read taken while the die was
// busy). Then REG_RB_FAULT must hold exactly the bits of HI and LO, ERR_RB_FAULT must be
// set and the error interrupt must have risen. While the bits are set the dies keep
// working by status polling (a second round with R/B still forced). Firmware releases
// the forced R/B lines and writes the bits to clear them: REG_RB_FAULT reads zero, and a
// last round on every die completes exact without setting any bit again.
class idn_test_rb_fault extends idn_test_recov_base;
  localparam int unsigned TMO_READ = 8000;
  int unsigned blk_next = 500;
  int unsigned die_hi;
  int unsigned die_lo;

  function new(idn_env env_i);
    super.new(env_i, "rb_fault");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_rb_fault t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.fw.poll_rb = 1;
    env.fw.timeout_read = TMO_READ;
    env.sb.check_plane_fail = 1;
    env.max_cycles = 4000000;
  endfunction

  function int unsigned ch_of(int unsigned di);
    return di / DIES_PER_CH;
  endfunction

  function int unsigned in_ch(int unsigned di);
    return di % DIES_PER_CH;
  endfunction

  // Per die: a read of a preloaded page, a program of a fresh page, an erase of a fresh
  // block, and a read of the page programmed, on rings spread over the four.
  task traffic(string what);
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    for (int unsigned d = 0; d < NUM_DIES; d++) begin
      env.preload_page(d, b, 0, T_MIN);
      env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), d % 4);
      env.fw.post(env.new_program(d, b + 1, 0, T_MAX), (d + 1) % 4);
      env.fw.post(env.new_erase(d, b + 2), (d + 2) % 4);
    end
    env.fw.wait_idle(800000, what);
    for (int unsigned d = 0; d < NUM_DIES; d++)
      env.fw.post(env.new_read(d, b + 1, 0, full_mask(), T_MAX), (d + 3) % 4);
    env.fw.wait_idle(800000, {what, ": read-back"});
  endtask

  task expect_rb_bits(logic [31:0] want, string what);
    logic [31:0] v;
    read_reg(REG_RB_FAULT, v);
    if (v != want)
      idn_dv_log::error($sformatf("rb_fault: %s: REG_RB_FAULT %h, expected %h", what, v, want));
  endtask

  virtual task body();
    logic [31:0] want;
    int unsigned err_edges0;
    bit seen;
    die_hi = 0;
    die_lo = (NUM_CH > 1) ? (NUM_CH - 1) * DIES_PER_CH : 1;
    want   = (32'h1 << die_hi) | (32'h1 << die_lo);
    clear_causes();
    env.apb.write(REG_RB_FAULT, 32'hFFFF_FFFF);
    expect_rb_bits(0, "after reset");
    err_edges0 = env.fw.irq_err_edges;
    env.phy[ch_of(die_hi)].rb_force[in_ch(die_hi)] = idn_phy_model::RB_STUCK_HIGH;
    fork
      begin
        int unsigned n;
        n = 0;
        while (env.dies[die_lo].arr_op != idn_nand_die::ARR_READ && n < 400000) begin
          env.wait_cycles(1);
          n++;
        end
        env.phy[ch_of(die_lo)].rb_force[in_ch(die_lo)] = idn_phy_model::RB_STUCK_LOW;
      end
    join_none
    traffic("R/B forced");
    expect_rb_bits(want, "after the first round");
    wait_cause(ERR_RB_FAULT, 4000, seen);
    if (!seen) idn_dv_log::error("rb_fault: ERR_RB_FAULT not set");
    if (env.fw.irq_err_edges == err_edges0) idn_dv_log::error("rb_fault: no error interrupt");
    // The bits set, R/B still forced: the dies are waited on by status polling.
    traffic("R/B still forced, bits set");
    expect_rb_bits(want, "after the second round");
    // Firmware clears the bits once R/B is repaired.
    env.phy[ch_of(die_hi)].rb_force[in_ch(die_hi)] = idn_phy_model::RB_DIE;
    env.phy[ch_of(die_lo)].rb_force[in_ch(die_lo)] = idn_phy_model::RB_DIE;
    env.apb.write(REG_RB_FAULT, want);
    expect_rb_bits(0, "after the write 1 to clear");
    clear_causes();
    traffic("R/B repaired");
    expect_rb_bits(0, "after the last round");
    wait_cause(ERR_RB_FAULT, 400, seen);
    if (seen) idn_dv_log::error("rb_fault: ERR_RB_FAULT set again with R/B repaired");
  endtask
endclass
