// idn_test_axi_stall: AXI ready waits and write-ID waits past REG_TIMEOUT_AXI (interface
// contract, "AXI stalls"), with REG_TIMEOUT_AXI at 2,000 core cycles.
// * Ready holds: the AXI model withholds ARREADY, AWREADY or WREADY from the next valid of
//   its channel for about three time-outs. The wait is not abandoned (AXI forbids
//   withdrawing a valid): the commands posted beside it complete with the status and data
//   the reference model predicts; the channel's bit of REG_AXI_STALL (AXI_STALL_AR, _AW,
//   _W) and ERR_AXI_STALL are set, and writing the bit clears it. A hold of half a
//   time-out sets no bit.
// * Write IDs held: the AXI model never answers the next data writes, as many as the DMA's
//   data-write IDs (axi_max_writes - DMA_CPL_IDS), so every such ID stays taken. Reads
//   posted then end ST_AXI_TIMEOUT (the ones that took the IDs by their response time-out,
//   the later ones by their wait for an ID), AXI_STALL_WID and ERR_AXI_STALL are set, a
//   program and an erase posted beside them complete normally (their transfers need no
//   write ID), and the test ends by completions: every tag and frame is back. Then the
//   withheld responses are given (the block drops them as late) and reads complete exact
//   again: no ID is lost.
// The AXI checker and the model's own check (a valid withdrawn during a hold) log any
// protocol error.
class idn_test_axi_stall extends idn_test_recov_base;
  localparam int unsigned TMO_AXI = 2000;  // core cycles
  localparam int unsigned HOLD_LONG = 7500;  // host cycles: about three time-outs
  localparam int unsigned HOLD_SHORT = 1200;  // host cycles: about half a time-out
  int unsigned blk_next = 600;

  function new(idn_env env_i);
    super.new(env_i, "axi_stall");
  endfunction

  static function idn_test_base make(idn_env env_i);
    idn_test_axi_stall t;
    t = new(env_i);
    return t;
  endfunction

  virtual function void setup();
    super.setup();
    env.max_cycles = 4000000;
  endfunction

  function int unsigned next_block();
    int unsigned b;
    b = blk_next;
    blk_next += 4;
    return b;
  endfunction

  // A read of die d and a program of the next die, posted on two rings.
  task traffic(int unsigned d);
    int unsigned b;
    b = next_block();
    env.preload_page(d, b, 0, T_MIN);
    env.fw.post(env.new_read(d, b, 0, full_mask(), T_MIN), 0);
    env.fw.post(env.new_program((d + 1) % NUM_DIES, b, 1, T_MIN), 1);
  endtask

  task expect_stall_bits(logic [31:0] want, string what);
    logic [31:0] v;
    read_reg(REG_AXI_STALL, v);
    v = v & ((32'h1 << AXI_STALL_BITS) - 1);
    if (v != want)
      idn_dv_log::error($sformatf("axi_stall: %s: REG_AXI_STALL %h, expected %h", what, v, want));
    if (v != 0) begin
      env.apb.write(REG_AXI_STALL, v);
      read_reg(REG_AXI_STALL, v);
      if ((v & ((32'h1 << AXI_STALL_BITS) - 1)) != 0)
        idn_dv_log::error($sformatf(
                          "axi_stall: %s: REG_AXI_STALL %h after its write 1 to clear", what, v));
    end
  endtask

  // Returns broken when commands of the case did not complete: the cases after it would
  // only wait on them.
  task case_ready(int unsigned ch, int unsigned bitn, bit long_hold, int unsigned d,
                  output bit broken);
    int unsigned n0;
    int unsigned n;
    bit seen;
    string what;
    string len_s;
    string ch_s;
    string how;
    len_s = "short";
    if (long_hold) len_s = "long";
    ch_s = "WREADY";
    if (ch == idn_axi_slave::RH_AR) ch_s = "ARREADY";
    if (ch == idn_axi_slave::RH_AW) ch_s = "AWREADY";
    what = $sformatf("%s %s hold", len_s, ch_s);
    clear_causes();
    env.apb.write(REG_AXI_STALL, (32'h1 << AXI_STALL_BITS) - 1);
    n0 = env.axi.n_ready_held[ch];
    env.axi.hold_ready(ch, long_hold ? HOLD_LONG : HOLD_SHORT);
    traffic(d);
    env.fw.wait_idle(200000, what);
    broken = (env.fw.outstanding() != 0);
    if (broken) begin
      logic [31:0] cause;
      logic [31:0] desc_err;
      read_reg(REG_ERR_CAUSE, cause);
      read_reg(REG_DESC_ERR, desc_err);
      idn_dv_log::error($sformatf(
                        "axi_stall: %s: %0d commands not completed (%s %h, %s %h)",
                        what,
                        env.fw.outstanding(),
                        "REG_ERR_CAUSE",
                        cause,
                        "REG_DESC_ERR",
                        desc_err
                        ));
    end
    n = 0;
    while (env.axi.n_ready_held[ch] == n0 && n < 40000) begin
      env.wait_cycles(100);
      n += 100;
    end
    if (env.axi.n_ready_held[ch] == n0) begin
      idn_dv_log::error($sformatf("axi_stall: %s: the hold never ran its length", what));
      env.axi.hold_ready(ch, 0);
    end
    wait_cause(ERR_AXI_STALL, long_hold ? 4000 : 1000, seen);
    how = "not set";
    if (seen) how = "set by a wait shorter than REG_TIMEOUT_AXI";
    if (seen != long_hold)
      idn_dv_log::error($sformatf("axi_stall: %s: ERR_AXI_STALL %s", what, how));
    expect_stall_bits(long_hold ? (32'h1 << bitn) : 32'h0, what);
    if (!broken) env.check_resources({"after ", what});
  endtask

  task case_write_ids();
    int unsigned n_ids;
    int unsigned k;
    logic [31:0] tmo0;
    logic [31:0] v;
    bit seen;
    idn_cmd reads[$];
    string what;
    what = "every data-write ID held";
    env.fw.wait_idle(400000, {what, ": before"});
    clear_causes();
    env.apb.write(REG_AXI_STALL, (32'h1 << AXI_STALL_BITS) - 1);
    read_reg(REG_STAT_AXI_TIMEOUT, tmo0);
    n_ids = CFG.axi_max_writes - idn_cfg_pkg::DMA_CPL_IDS;
    k = env.axi.stall_log.size();
    // Data writes only: the completion ring lies below the data region.
    env.axi.add_stall(0, env.axi.data_lo, 64'hFFFF_FFFF_FFFF_FFFF, n_ids, 0);
    for (int unsigned i = 0; i < n_ids + 3; i++) begin
      idn_cmd c;
      int unsigned d;
      int unsigned b;
      d = i % NUM_DIES;
      b = next_block();
      env.preload_page(d, b, 0, T_MIN);
      c = env.new_read(d, b, 0, full_mask(), T_MIN);
      c.expect_axi_timeout = 1;
      env.fw.post(c, i % 4);
      reads.push_back(c);
    end
    begin
      int unsigned b;
      b = next_block();
      env.fw.post(env.new_program(0, b, 0, T_MIN), 1);
      env.fw.post(env.new_erase(1 % NUM_DIES, b + 1), 2);
    end
    env.fw.wait_idle(800000, what);
    if (env.axi.stall_log.size() - k != n_ids)
      idn_dv_log::error($sformatf(
                        "axi_stall: %s: %0d writes withheld, expected %0d",
                        what,
                        env.axi.stall_log.size() - k,
                        n_ids
                        ));
    wait_cause(ERR_AXI_STALL, 4000, seen);
    if (!seen) idn_dv_log::error($sformatf("axi_stall: %s: ERR_AXI_STALL not set", what));
    read_reg(REG_AXI_STALL, v);
    if (!v[AXI_STALL_WID])
      idn_dv_log::error($sformatf("axi_stall: %s: REG_AXI_STALL %h without AXI_STALL_WID", what, v
                        ));
    env.apb.write(REG_AXI_STALL, (32'h1 << AXI_STALL_BITS) - 1);
    check_count(REG_STAT_AXI_TIMEOUT, tmo0, 1, "REG_STAT_AXI_TIMEOUT", what, 1);
    env.check_resources({"after ", what});
    // The withheld responses come; the block drops them and its IDs are free again.
    env.axi.release_never();
    env.wait_cycles(4000);
    if (env.axi.stalls_open() != 0)
      idn_dv_log::error(
          $sformatf("axi_stall: %s: %0d late responses not taken", what, env.axi.stalls_open()));
    for (int unsigned i = 0; i < 2 * CFG.axi_max_writes; i++) begin
      int unsigned b;
      b = next_block();
      env.preload_page(i % NUM_DIES, b, 0, T_MAX);
      env.fw.post(env.new_read(i % NUM_DIES, b, 0, full_mask(), T_MAX), i % 4);
    end
    env.fw.wait_idle(800000, {what, ": reads after the late responses"});
    clear_causes();
  endtask

  virtual task body();
    bit broken;
    clear_causes();
    env.apb.write(REG_TIMEOUT_AXI, TMO_AXI);
    env.sb.check_op_count = 1;
    case_ready(idn_axi_slave::RH_AR, AXI_STALL_AR, 1, 0, broken);
    if (!broken) case_ready(idn_axi_slave::RH_AW, AXI_STALL_AW, 1, 1 % NUM_DIES, broken);
    if (!broken) case_ready(idn_axi_slave::RH_W, AXI_STALL_W, 1, 2 % NUM_DIES, broken);
    if (!broken) case_ready(idn_axi_slave::RH_AR, AXI_STALL_AR, 0, 3 % NUM_DIES, broken);
    if (!broken) case_ready(idn_axi_slave::RH_W, AXI_STALL_W, 0, 0, broken);
    if (broken) begin
      // Commands of a hold never completed: the firmware forgets them and the test ends.
      idn_dv_log::error("axi_stall: commands of a ready hold never completed; later cases not run");
      env.fw.reset_state();
      return;
    end
    case_write_ids();
  endtask
endclass
