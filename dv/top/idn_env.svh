// idn_env: builds the environment around the block: host memory, AXI memory model, APB
// driver, firmware driver, one PHY model with its dies per channel, reference model,
// scoreboard and coverage. Runs the agents, drives the resets, keeps the cycle watchdog
// that fails a hung test, and offers the backdoor preload and fault-injection helpers
// the tests use. Every helper that changes the dies also tells the reference model.
// Sets the PHY receive-timing knobs (split groups, pauses, the pair mode that makes two
// channels deliver data-out in the same cycles) and checks at the end of every test that
// every buffer frame is back in the free list and no tag is busy in the tag table.
// Keeps the bench's copy of the block's opcode table (opc, shared by every die model): an
// APB monitor applies every write the block completes on its register port, whoever made
// it, and the reset values while the block's reset is asserted.
class idn_env;
  virtual idn_clkrst_if cr_vif;
  virtual idn_axi_if    axi_vif;
  virtual idn_apb_if    apb_vif;
  virtual idn_irq_if    irq_vif;
  virtual idn_phy_if    phy_vif             [  NUM_CH];

  idn_host_mem          mem;
  idn_axi_slave         axi;
  idn_apb_driver        apb;
  idn_nand_timing       tm;
  idn_phy_model         phy                 [  NUM_CH];
  idn_nand_die          dies                [NUM_DIES];
  idn_ref_model         model;
  idn_coverage          cov;
  idn_scoreboard        sb;
  idn_fw_driver         fw;
  idn_opc_table         opc;

  longint unsigned      cycle;
  longint unsigned      max_cycles                      = 200000;
  bit                   watchdog_fired;

  // Receive pair mode: channel 2k and 2k+1 hold due bytes (at most rx_pair_hold_max cycles)
  // until the partner has bytes due too.
  bit                   rx_pair_mode;
  int unsigned          rx_pair_hold_max                = 24;
  int unsigned          rx_pair_held        [  NUM_CH];
  longint unsigned      rx_pair_both_cycles;
  int unsigned          settle_cycles                   = 4000;

  function new(virtual idn_clkrst_if cr_i, virtual idn_axi_if axi_i, virtual idn_apb_if apb_i,
               virtual idn_irq_if irq_i, virtual idn_phy_if phy_i[NUM_CH]);
    cr_vif = cr_i;
    axi_vif = axi_i;
    apb_vif = apb_i;
    irq_vif = irq_i;
    phy_vif = phy_i;
    mem = new();
    axi = new(axi_vif, mem);
    apb = new(apb_vif);
    tm = new();
    cov = new();
    model = new(mem);
    sb = new(mem, cov);
    opc = new();
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      phy[c] = new(c, phy_vif[c], tm);
      for (int unsigned d = 0; d < DIES_PER_CH; d++) begin
        dies[c*DIES_PER_CH+d] = phy[c].dies[d];
        dies[c*DIES_PER_CH+d].opc = opc;
        sb.dies[c*DIES_PER_CH+d] = phy[c].dies[d];
      end
    end
    fw = new(apb, mem, model, sb, axi, cov, tm, irq_vif);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Die settings and faults (dies and reference model together).
  // ---------------------------------------------------------------------------------------
  function void set_die_times(int unsigned t_r, int unsigned t_prog, int unsigned t_bers);
    foreach (dies[i]) begin
      dies[i].t_r = t_r;
      dies[i].t_prog = t_prog;
      dies[i].t_bers = t_bers;
      dies[i].t_dbsy = tm.t_dbsy;
      dies[i].t_feat = tm.t_feat;
    end
  endfunction

  function void set_suspend_opcodes(byte unsigned susp, byte unsigned resume);
    fw.suspend_defined = 1;
    fw.suspend_opc = susp;
    fw.resume_opc = resume;
    foreach (dies[i]) begin
      dies[i].suspend_defined = 1;
      dies[i].suspend_opc = susp;
      dies[i].resume_opc = resume;
    end
  endfunction

  // Flip the bit of codeword bit index idx of sector s (byte idx/8, bit 7 - idx%8) of a
  // packed page: the sector starts at column s * pitch(t), t the page's as the model holds
  // it when t is -1 (an error when the model holds no ECC sector there).
  function void inject_flip(int unsigned die, int unsigned row, int unsigned s, int unsigned idx,
                            bit first_only = 0, int unsigned reads = 0, int t = -1);
    int unsigned col;
    int unsigned bitn;
    if (t < 0) t = model.stored_t(die, row, s);
    if (t <= 0) begin
      idn_dv_log::error(
          $sformatf(
          "env: flip in sector %0d of die %0d row %h: the page's t is unknown", s, die, row));
      return;
    end
    col  = sector_col(s, t) + idx / 8;
    bitn = 7 - (idx % 8);
    dies[die].add_flip(row, col, bitn, first_only, reads);
    model.add_flip(die, row, col, bitn, first_only, reads);
  endfunction

  // count distinct random flips inside the codeword at capability t (pad bits excluded).
  function void inject_random(int unsigned die, int unsigned row, int unsigned s, int unsigned t,
                              int unsigned count, bit first_only = 0, int unsigned reads = 0);
    int unsigned n;
    bit used[int unsigned];
    n = MSG_BITS + par_bits(t);
    while (used.size() < count) begin
      int unsigned idx;
      idx = $urandom % n;
      if (used.exists(idx)) continue;
      used[idx] = 1;
      inject_flip(die, row, s, idx, first_only, reads, t);
    end
  endfunction

  function void inject_prog_fail(int unsigned die, int unsigned row);
    dies[die].prog_fail_rows[row] = 1;
    model.prog_fail[idn_ref_model::key(die, row)] = 1;
  endfunction

  function void inject_erase_fail(int unsigned die, int unsigned block);
    dies[die].erase_fail_blocks[block] = 1;
    model.erase_fail[(longint'(die)<<32)|block] = 1;
  endfunction

  function void inject_stuck(int unsigned die);
    dies[die].stuck_next = 1;
    model.stuck[die] = 1;
  endfunction

  // The die drives no byte from its next status read (70h or 78h) until reset.
  function void inject_silent_status(int unsigned die);
    dies[die].silent_status_next = 1;
    model.silent_status[die] = 1;
  endfunction

  // The die stops driving after after_bytes bytes of its next data-out, until reset.
  function void inject_stop_dout(int unsigned die, int unsigned after_bytes);
    dies[die].arm_stop_dout(after_bytes);
    model.stuck[die] = 1;
  endfunction

  // Receive-timing knobs of every PHY model.
  function void set_rx_timing(int unsigned split_pct, int unsigned pause_pct, bit pair_mode,
                              int unsigned pause_max = 6);
    foreach (phy[c]) begin
      phy[c].rx_split_pct = split_pct;
      phy[c].rx_pause_pct = pause_pct;
      phy[c].rx_pause_max = (pause_max == 0) ? 1 : pause_max;
    end
    rx_pair_mode = pair_mode;
  endfunction

  // Backdoor preload of a page with the model's own encoding of random data (t per page).
  function void preload_page(int unsigned die, int unsigned block, int unsigned page,
                             int unsigned t, logic [31:0] user_meta = 32'h0);
    idn_cmd c;
    byte unsigned data[];
    byte unsigned pg[];
    int state[];
    c = new();
    c.opcode = DESC_OP_PROGRAM;
    c.die = die;
    c.block = block;
    c.page = page;
    c.t = t;
    c.mask = (1 << PAGE_SECTORS) - 1;
    c.user_meta = user_meta;
    data = new[PAGE_SECTORS * SECTOR_BYTES];
    foreach (data[i]) data[i] = 8'($urandom);
    model.build_page(c, data, pg, state);
    model.set_page(die, idn_ref_model::row_of(block, page), pg, state);
    dies[die].load_page(idn_ref_model::row_of(block, page), pg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Command builders.
  // ---------------------------------------------------------------------------------------
  function idn_cmd new_read(int unsigned die, int unsigned block, int unsigned page,
                            int unsigned mask, int unsigned t, bit raw = 0,
                            int unsigned retry_max = 0, bit simple_sgl = 0);
    idn_cmd c;
    c = new();
    c.opcode = DESC_OP_READ;
    c.die = die;
    c.block = block;
    c.page = page;
    c.mask = mask;
    c.t = t;
    c.raw = raw;
    c.retry_max = retry_max;
    fw.make_sgl(c, fw.data_bytes(c), simple_sgl);
    fw.fill_pattern(c, 8'hA5);
    return c;
  endfunction

  function idn_cmd new_program(int unsigned die, int unsigned block, int unsigned page,
                               int unsigned t, bit raw = 0, bit simple_sgl = 0);
    idn_cmd c;
    c = new();
    c.opcode = DESC_OP_PROGRAM;
    c.die = die;
    c.block = block;
    c.page = page;
    c.mask = (1 << PAGE_SECTORS) - 1;
    c.t = t;
    c.raw = raw;
    c.user_meta = $urandom;
    fw.make_sgl(c, fw.data_bytes(c), simple_sgl);
    fw.fill_random(c);
    return c;
  endfunction

  function idn_cmd new_erase(int unsigned die, int unsigned block);
    idn_cmd c;
    c = new();
    c.opcode = DESC_OP_ERASE;
    c.die = die;
    c.block = block;
    c.page = 0;
    c.mask = (1 << PAGE_SECTORS) - 1;
    c.t = T_MIN;
    c.seg_count = 0;
    return c;
  endfunction

  function idn_cmd new_reset(int unsigned die);
    idn_cmd c;
    c = new_erase(die, 0);
    c.opcode = DESC_OP_RESET;
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Run control.
  // ---------------------------------------------------------------------------------------
  task reset_block(int unsigned core_cycles = 20);
    cr_vif.rst_n  <= 1'b0;
    cr_vif.hrst_n <= 1'b0;
    repeat (core_cycles) @(negedge cr_vif.clk);
    @(negedge cr_vif.clk);
    cr_vif.rst_n <= 1'b1;
    @(negedge cr_vif.hclk);
    cr_vif.hrst_n <= 1'b1;
    repeat (10) @(negedge cr_vif.clk);
  endtask

  // One of the block's two resets asserted alone (core: rst_ni, else hrst_ni); by the
  // contract either resets both clock domains of the block. The bench's agents and
  // checkers see both pins combined (idn_tb_top), as the AXI interconnect and the PHY of
  // the block would be reset with it: the AXI memory drops its bursts in flight, each PHY
  // model its transmit FIFO, owed credits and receive queue. The dies are not reset (the
  // firmware resets them by descriptor).
  task reset_domain(bit core, int unsigned core_cycles = 20);
    if (core) cr_vif.rst_n <= 1'b0;
    else cr_vif.hrst_n <= 1'b0;
    repeat (core_cycles) @(negedge cr_vif.clk);
    if (core) cr_vif.rst_n <= 1'b1;
    else begin
      @(negedge cr_vif.hclk);
      cr_vif.hrst_n <= 1'b1;
    end
    repeat (10) @(negedge cr_vif.clk);
  endtask

  // Transmit-credit delay of every PHY model (percent of played entries, at most max_delay
  // cycles).
  function void set_tx_credit_delay(int unsigned pct, int unsigned max_delay = 8);
    foreach (phy[c]) begin
      phy[c].tx_credit_delay_pct = pct;
      phy[c].tx_credit_delay_max = (max_delay == 0) ? 1 : max_delay;
    end
  endfunction

  task start();
    apb.idle();
    axi_vif.rsp <= '0;
    fork
      axi.run();
      fw.reaper();
      fw.irq_monitor();
      apb_monitor();
    join_none
    fork
      run_phys();
    join_none
  endtask

  // The opcode table copy: reset values while the block's reset is asserted (the APB
  // interface's reset is both of the block's resets combined), and every write the block
  // completes on its register port. Sampled as the APB driver samples pready, 1 ps after
  // the host clock's falling edge: an access phase with pready high there completes at the
  // next rising edge (the checker keeps the request stable through the access).
  task apb_monitor();
    forever begin
      @(negedge apb_vif.clk);
      #1;
      if (apb_vif.rst_n !== 1'b1) begin
        opc.reset();
      end else if (apb_vif.req.psel && apb_vif.req.penable && apb_vif.req.pwrite &&
                   apb_vif.rsp.pready === 1'b1 && apb_vif.rsp.pslverr !== 1'b1) begin
        opc.write({apb_vif.req.paddr[11:2], 2'b00}, apb_vif.req.pwdata, apb_vif.req.pstrb);
      end
    end
  endtask

  // All PHY models in one process: one wake-up per edge for every channel.
  task run_phys();
    foreach (phy[c]) phy[c].init_pins();
    forever begin
      @(negedge cr_vif.clk);
      count_cycle();
      pair_holds();
      foreach (phy[c]) phy[c].drive_cycle();
      pair_count();
      #1;
      foreach (phy[c]) phy[c].sample_cycle();
    end
  endtask

  // Pair mode: hold a channel's due bytes while its partner has none, for a bounded time.
  function void pair_holds();
    foreach (phy[c]) begin
      int unsigned mate;
      bit due;
      mate = c ^ 1;
      due = phy[c].rxq.size() != 0 && phy[c].rxq[0].due <= phy[c].cycle + 1;
      phy[c].rx_hold = 0;
      if (!rx_pair_mode || mate >= NUM_CH || !due) begin
        rx_pair_held[c] = 0;
        continue;
      end
      if (!(phy[mate].rxq.size() != 0 && phy[mate].rxq[0].due <= phy[mate].cycle + 1) &&
          rx_pair_held[c] < rx_pair_hold_max) begin
        phy[c].rx_hold = 1;
        rx_pair_held[c]++;
      end else begin
        rx_pair_held[c] = 0;
      end
    end
  endfunction

  function void pair_count();
    for (int unsigned c = 0; c + 1 < NUM_CH; c += 2)
    if (phy[c].rx_delivered && phy[c+1].rx_delivered) rx_pair_both_cycles++;
  endfunction

  // End state: every frame in the free list, no tag busy. The completion is written
  // before the last frame may be returned, so the check waits a bounded settle time.
  task check_resources(string what = "at the end of the test");
    int unsigned n;
    n = 0;
    while (n < settle_cycles && !(idn_dv_cfg_pkg::probe_free_seen &&
           idn_dv_cfg_pkg::probe_tags_seen &&
           idn_dv_cfg_pkg::probe_free_frames == NUM_FRAMES &&
           idn_dv_cfg_pkg::probe_tags_busy == '0)) begin
      @(negedge cr_vif.clk);
      n++;
    end
    if (!idn_dv_cfg_pkg::probe_free_seen || !idn_dv_cfg_pkg::probe_tags_seen) begin
      idn_dv_log::error($sformatf(
                        "resources: probe not live %s (frames %0d, tags %0d)",
                        what,
                        idn_dv_cfg_pkg::probe_free_seen,
                        idn_dv_cfg_pkg::probe_tags_seen
                        ));
      return;
    end
    idn_dv_log::info($sformatf(
                     "resources: %0d of %0d frames free, %0d tags busy %s",
                     idn_dv_cfg_pkg::probe_free_frames,
                     NUM_FRAMES,
                     $countones(
                         idn_dv_cfg_pkg::probe_tags_busy
                     ),
                     what
                     ));
    if (idn_dv_cfg_pkg::probe_free_frames != NUM_FRAMES)
      idn_dv_log::error($sformatf(
                        "resources: %0d of %0d frames free %s (%0d leaked)",
                        idn_dv_cfg_pkg::probe_free_frames,
                        NUM_FRAMES,
                        what,
                        NUM_FRAMES - idn_dv_cfg_pkg::probe_free_frames
                        ));
    if (idn_dv_cfg_pkg::probe_tags_busy != '0)
      idn_dv_log::error($sformatf(
                        "resources: %0d tags still busy in the tag table %s (%h)",
                        $countones(
                            idn_dv_cfg_pkg::probe_tags_busy
                        ),
                        what,
                        idn_dv_cfg_pkg::probe_tags_busy
                        ));
  endtask

  function int unsigned frames_leaked();
    return idn_dv_cfg_pkg::probe_free_frames >= NUM_FRAMES ? 0 :
        NUM_FRAMES - idn_dv_cfg_pkg::probe_free_frames;
  endfunction

  // Cover points sampled in the cycle of their event: the command cycles the PHY models
  // decoded (a suspend command among them), the t_clr and t_ar checks they counted (a
  // t_clr past t_whr - t_calh, a status enhanced byte) and the events the bound RTL
  // probes counted.
  int unsigned cov_seen[idn_dv_cfg_pkg::COV_EVENTS];
  int unsigned cov_plane_switch_seen[NUM_DIES];
  int unsigned cov_rcol_enh_off_seen[NUM_DIES];
  longint unsigned clr_binding_seen[NUM_CH];
  longint unsigned ar_status_enh_seen[NUM_CH];

  function void sample_cycle_coverage();
    foreach (phy[c]) begin
      foreach (phy[c].cmd_seen[i]) begin
        cov.sample_cmd(phy[c].cmd_seen[i]);
        if (fw.suspend_defined && phy[c].cmd_seen[i] == fw.suspend_opc)
          cov.sample_event(idn_coverage::EV_SUSPEND);
      end
      phy[c].cmd_seen.delete();
      if (phy[c].n_clr_binding != clr_binding_seen[c]) begin
        clr_binding_seen[c] = phy[c].n_clr_binding;
        cov.sample_event(idn_coverage::EV_CLR_BEYOND_WHR);
      end
      if (phy[c].n_ar_status_enh != ar_status_enh_seen[c]) begin
        ar_status_enh_seen[c] = phy[c].n_ar_status_enh;
        cov.sample_event(idn_coverage::EV_AR_STATUS_ENH);
      end
    end
    for (int unsigned i = 0; i < idn_dv_cfg_pkg::COV_EVENTS; i++) begin
      if (idn_dv_cfg_pkg::cov_hits[i] != cov_seen[i]) begin
        cov_seen[i] = idn_dv_cfg_pkg::cov_hits[i];
        cov.sample_event(idn_coverage::EV_PROBE + i);
      end
    end
    foreach (dies[d]) begin
      if (dies[d].n_cache_plane_switch != cov_plane_switch_seen[d]) begin
        cov_plane_switch_seen[d] = dies[d].n_cache_plane_switch;
        cov.sample_event(idn_coverage::EV_CACHE_PLANE_SWITCH);
      end
      if (dies[d].n_chg_rcol_enh_off != cov_rcol_enh_off_seen[d]) begin
        cov_rcol_enh_off_seen[d] = dies[d].n_chg_rcol_enh_off;
        cov.sample_event(idn_coverage::EV_RCOL_ENH_OFF);
      end
    end
  endfunction

  // The core cycle count and the watchdog, once per core cycle.
  function void count_cycle();
    sample_cycle_coverage();
    cycle++;
    fw.core_cycle = cycle;
    if (cycle == max_cycles && !watchdog_fired) begin
      watchdog_fired = 1;
      idn_dv_log::error($sformatf("watchdog: test still running after %0d core cycles", max_cycles
                        ));
    end
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(negedge cr_vif.clk);
  endtask

  function void report();
    longint unsigned busy;
    string s;
    sample_cycle_coverage();
    s = "";
    foreach (sb.n_status[st]) s = {s, $sformatf(" %h:%0d", st, sb.n_status[st])};
    $display("summary: %0d posted, %0d completions, statuses%s, %0d bytes checked", fw.n_posted,
             sb.n_completions, s, sb.checked_bytes);
    busy = 0;
    foreach (phy[c]) busy += phy[c].busy_entries;
    $display("summary: %0d PHY entries with strobes, %0d timing violations, %0d APB accesses",
             busy, total_timing_errors(), apb.accesses);
    cov.report();
  endfunction

  function int unsigned total_timing_errors();
    int unsigned n;
    n = 0;
    foreach (phy[c]) n += phy[c].timing_errors;
    return n;
  endfunction
endclass
