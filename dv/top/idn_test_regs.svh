// idn_test_regs: the register file against the register map generated from the SystemRDL
// description (idn_regs_map_pkg, the expected values; the register file is hand-written).
// Right after reset, before any other access: every register reads without PSLVERR and its
// defined reset bits hold the reset value (write-only registers are not read). Then every
// register without a write side effect: two patterns (alternating bits, then random)
// written over its read-write bits, with clamped fields written inside their range and
// once above it (read back as the maximum); read-write bits read back as written, read-only
// bits with a defined value keep it, write-1-to-clear bits are not set by writing; the reset
// value is written back. Finally every word address outside the map answers a read with
// PSLVERR, and every fourth one a write. Fails on any difference.
class idn_test_regs extends idn_test_base;
  int unsigned n_checked;

  function new(idn_env env_i);
    super.new(env_i, "regs");
  endfunction

  function bit mapped(logic [11:0] a);
    foreach (idn_regs_map_pkg::MAP_REGS[i]) if (idn_regs_map_pkg::MAP_REGS[i].addr == a) return 1;
    return 0;
  endfunction

  task check_reset();
    foreach (idn_regs_map_pkg::MAP_REGS[i]) begin
      idn_regs_map_pkg::map_reg_t r;
      logic [31:0] v;
      bit err;
      r = idn_regs_map_pkg::MAP_REGS[i];
      if (r.rd_mask == 0) continue;
      env.apb.transfer(0, r.addr, 32'h0, v, err);
      n_checked++;
      if (err)
        idn_dv_log::error(
            $sformatf("regs: %s (%h): PSLVERR on read", idn_regs_map_pkg::MAP_NAMES[i], r.addr));
      else if ((v & r.reset_mask) != (r.reset & r.reset_mask))
        idn_dv_log::error($sformatf(
                          "regs: %s (%h): reset value %h, expected %h under mask %h",
                          idn_regs_map_pkg::MAP_NAMES[i],
                          r.addr,
                          v,
                          r.reset,
                          r.reset_mask
                          ));
    end
  endtask

  // Writes w, reads back, checks every bit class; returns the value read.
  task write_check(int unsigned i, logic [31:0] w, logic [31:0] expect_rw);
    idn_regs_map_pkg::map_reg_t r;
    logic [31:0] prior;
    logic [31:0] v;
    logic [31:0] ro;
    bit err;
    r = idn_regs_map_pkg::MAP_REGS[i];
    env.apb.transfer(0, r.addr, 32'h0, prior, err);
    env.apb.transfer(1, r.addr, w, v, err);
    if (err)
      idn_dv_log::error($sformatf(
                        "regs: %s (%h): PSLVERR on write", idn_regs_map_pkg::MAP_NAMES[i], r.addr));
    env.apb.transfer(0, r.addr, 32'h0, v, err);
    n_checked++;
    ro = r.rd_mask & r.reset_mask & ~r.wr_mask & ~r.w1c_mask & ~r.clamp_mask;
    if ((v & r.rd_mask & (r.wr_mask | r.clamp_mask)) != (expect_rw & r.rd_mask &
                                                          (r.wr_mask | r.clamp_mask)))
      idn_dv_log::error($sformatf(
                        "regs: %s (%h): wrote %h, read %h (writable bits %h)",
                        idn_regs_map_pkg::MAP_NAMES[i],
                        r.addr,
                        w,
                        v,
                        r.wr_mask | r.clamp_mask
                        ));
    if ((v & ro) != (prior & ro))
      idn_dv_log::error($sformatf(
                        "regs: %s (%h): read-only bits %h changed from %h to %h",
                        idn_regs_map_pkg::MAP_NAMES[i],
                        r.addr,
                        ro,
                        prior & ro,
                        v & ro
                        ));
    if ((v & r.w1c_mask & ~prior) != 0)
      idn_dv_log::error($sformatf(
                        "regs: %s (%h): writing set write-1-to-clear bits %h",
                        idn_regs_map_pkg::MAP_NAMES[i],
                        r.addr,
                        v & r.w1c_mask & ~prior
                        ));
  endtask

  // A value for the clamped field inside its range (or above it when over is set).
  function logic [31:0] clamp_value(idn_regs_map_pkg::map_reg_t r, bit over,
                                    output logic [31:0] expect_field);
    int unsigned lsb;
    logic [31:0] f;
    logic [31:0] fmax;
    lsb = 0;
    while (lsb < 32 && !r.clamp_mask[lsb]) lsb++;
    fmax = r.clamp_mask >> lsb;
    if (over && r.clamp_max < fmax) begin
      f = r.clamp_max + 1;
      expect_field = r.clamp_max << lsb;
    end else begin
      f = r.clamp_min + $urandom % (r.clamp_max - r.clamp_min + 1);
      expect_field = f << lsb;
    end
    return (f << lsb) & r.clamp_mask;
  endfunction

  task check_access();
    foreach (idn_regs_map_pkg::MAP_REGS[i]) begin
      idn_regs_map_pkg::map_reg_t r;
      logic [31:0] pats[3];
      r = idn_regs_map_pkg::MAP_REGS[i];
      if (r.wr_effect || (r.wr_mask == 0 && r.clamp_mask == 0)) continue;
      pats = '{32'h5555_5555, 32'hAAAA_AAAA, $urandom};
      foreach (pats[k]) begin
        logic [31:0] w;
        logic [31:0] exp_field;
        exp_field = 0;
        w = pats[k] & r.wr_mask;
        if (r.clamp_mask != 0) w |= clamp_value(r, k == 2, exp_field);
        write_check(i, w, (w & r.wr_mask) | exp_field);
      end
      begin
        logic [31:0] v;
        bit err;
        env.apb.transfer(1, r.addr, r.reset, v, err);
      end
    end
  endtask

  task check_unmapped();
    int unsigned n;
    n = 0;
    for (int unsigned a = 0; a < 4096; a += 4) begin
      logic [31:0] v;
      bit err;
      if (mapped(12'(a))) continue;
      env.apb.transfer(0, 12'(a), 32'h0, v, err);
      if (!err) idn_dv_log::error($sformatf("regs: read of unmapped %h without PSLVERR", a));
      if (n % 4 == 0) begin
        env.apb.transfer(1, 12'(a), 32'hFFFF_FFFF, v, err);
        if (!err) idn_dv_log::error($sformatf("regs: write of unmapped %h without PSLVERR", a));
      end
      n++;
    end
    idn_dv_log::info($sformatf("regs: %0d register checks, %0d unmapped addresses", n_checked, n));
    if (n_checked < idn_regs_map_pkg::NUM_MAP_REGS || n == 0)
      idn_dv_log::error("regs: the map was not covered");
  endtask

  virtual task run();
    setup();
    env.start();
    env.reset_block();
    check_reset();
    check_access();
    check_unmapped();
    env.fw.configure();
    env.preload_page(0, 5, 0, T_MIN);
    env.fw.post(env.new_read(0, 5, 0, full_mask(), T_MIN), 0);
    env.fw.wait_idle(drain_cycles, "after the register test");
    env.sb.final_check();
    env.check_resources();
  endtask
endclass
