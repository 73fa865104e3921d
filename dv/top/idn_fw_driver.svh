// idn_fw_driver: the firmware of the environment. Programs the registers over APB, builds
// 64-byte descriptors and scatter lists in host memory, posts them into the four
// submission rings and rings the doorbells, reaps 16-byte completions by phase bit and
// writes the consumed index back to REG_CPL_HEAD. Tags and ring slots are allocated here;
// every posted command goes through the reference model and the scoreboard first. A tag
// the firmware allocated is free again only once REG_CPL_HEAD has moved past its
// completion (the interface contract's firmware rule for late aborts).
class idn_fw_driver;
  localparam longint unsigned RING_BASE = 64'h0000_1000_0000;
  localparam longint unsigned RING_STEP = 64'h0000_0010_0000;
  localparam longint unsigned CPL_BASE = 64'h0000_2000_0000;
  localparam longint unsigned DATA_BASE = 64'h0000_4000_0000;
  localparam realtime HOST_PERIOD = 2000ps;

  virtual idn_irq_if        irq_vif;
  idn_apb_driver            apb;
  idn_host_mem              mem;
  idn_ref_model             model;
  idn_scoreboard            sb;
  idn_axi_slave             axi;
  idn_coverage              cov;
  idn_nand_timing           tm;

  // Register settings.
  bit                       scramble_en                                     = 1;
  bit                       suspend_en                                      = 0;
  bit                       poll_rb                                         = 0;
  int unsigned              erased_thresh                                   = 64;
  logic              [15:0] scramble_key                                    = 16'h5A3C;
  int unsigned              poll_interval                                   = 64;
  int unsigned              timeout_read                                    = 200000;
  int unsigned              timeout_prog                                    = 400000;
  int unsigned              timeout_erase                                   = 800000;
  int unsigned              timeout_misc                                    = 100000;
  int unsigned              ring_log2                                 [ 4]  = '{6, 6, 6, 6};
  int unsigned              ring_weight                               [ 4]  = '{1, 1, 1, 1};
  int unsigned              cpl_log2                                        = 8;
  int unsigned              irq_coal_count                                  = 1;
  int unsigned              irq_coal_timeout                                = 64;
  bit                       suspend_defined                                 = 0;
  byte unsigned             suspend_opc                                     = 8'h61;
  byte unsigned             resume_opc                                      = 8'hD2;
  bit                       retry_defined                                   = 1;
  byte unsigned             retry_feat_addr                                 = 8'h89;
  logic              [31:0] retry_default                                   = 32'h0000_0000;
  logic              [31:0] retry_table                               [16];
  // Opcode table entries of the attached parts that differ from the reset values (index:
  // opc_idx_e, value: the register's word), written in the bring-up with the suspend and
  // resume opcodes.
  logic              [31:0] opc_entries[int unsigned];

  // State.
  int unsigned              ring_tail                                 [ 4];
  bit                       doorbell_owed                             [ 4];
  int unsigned              ring_out                                  [ 4];
  int unsigned              cpl_head;
  bit                       cpl_phase;
  bit                       tag_used[int unsigned];
  // Tags of the completions the reaper has taken before its REG_CPL_HEAD write: alloc_tag
  // hands none of them out, not even one that a test has freed itself
  bit                       tag_unwritten[int unsigned];
  longint unsigned          data_next;
  int unsigned              n_posted;
  int unsigned              n_reaped;
  int unsigned              cpl_wraps;
  int unsigned              irq_cpl_edges;
  int unsigned              irq_err_edges;
  bit                       reaper_on;
  // reset_state calls, so that the reaper frees no tag across a reset of the block
  int unsigned              resets_seen;
  int unsigned              reap_interval                                   = 8;
  longint unsigned          core_cycle;  // updated by the environment

  function new(idn_apb_driver apb_i, idn_host_mem mem_i, idn_ref_model model_i, idn_scoreboard sb_i,
               idn_axi_slave axi_i, idn_coverage cov_i, idn_nand_timing tm_i,
               virtual idn_irq_if irq_i);
    apb = apb_i;
    mem = mem_i;
    model = model_i;
    sb = sb_i;
    axi = axi_i;
    cov = cov_i;
    tm = tm_i;
    irq_vif = irq_i;
    foreach (retry_table[i]) retry_table[i] = {8'h00, 8'h00, 8'(i + 1), 8'(8'h10 + i)};
    data_next   = DATA_BASE;
    axi.data_lo = DATA_BASE;
  endfunction

  function longint unsigned ring_base(int unsigned r);
    return RING_BASE + r * RING_STEP;
  endfunction

  function int unsigned ring_size(int unsigned r);
    return 1 << ring_log2[r];
  endfunction

  function int unsigned cpl_size();
    return 1 << cpl_log2;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register programming.
  // ---------------------------------------------------------------------------------------
  // The board's part of the set-up (the flash's timings and time-outs, the erased
  // threshold, the scrambler key, the poll interval), with the block disabled; the C
  // driver's test runs it before the driver brings the block up.
  task board_init();
    apb.write(REG_CTRL, 32'h0);
    apb.write(REG_ERASED_THRESH, erased_thresh);
    apb.write(REG_SCRAMBLE_KEY, 32'(scramble_key));
    apb.write(REG_POLL_INTERVAL, poll_interval);
    apb.write(REG_TIMEOUT_READ, timeout_read);
    apb.write(REG_TIMEOUT_PROG, timeout_prog);
    apb.write(REG_TIMEOUT_ERASE, timeout_erase);
    apb.write(REG_TIMEOUT_MISC, timeout_misc);
    apb.write(REG_T_WC, tm.t_wc);
    apb.write(REG_T_ADL, tm.t_adl);
    apb.write(REG_T_WHR, tm.t_whr);
    apb.write(REG_T_RHW, tm.t_rhw);
    apb.write(REG_T_WB, tm.t_wb);
    apb.write(REG_T_CCS, tm.t_ccs);
    apb.write(REG_T_RR, tm.t_rr);
    apb.write(REG_T_FEAT, tm.t_feat);
    apb.write(REG_T_DBSY, tm.t_dbsy);
    apb.write(REG_T_CALH, tm.t_calh);
    apb.write(REG_T_CLR, tm.t_clr);
    apb.write(REG_T_AR, tm.t_ar);
  endtask

  task configure();
    logic [31:0] id;
    reaper_on = 0;
    model.scramble_en = scramble_en;
    model.scramble_key = scramble_key;
    model.erased_thresh = erased_thresh;
    apb.read(REG_ID, id);
    if (id != ID_VALUE)
      idn_dv_log::error($sformatf("fw: REG_ID reads %h, expected %h", id, ID_VALUE));
    board_init();
    for (int unsigned r = 0; r < 4; r++) begin
      mem.fill(ring_base(r), ring_size(r) * DESC_BYTES, 8'h00);
      apb.write(REG_RING_BASE + 12'(16 * r), ring_base(r) [31:0]);
      apb.write(REG_RING_BASE + 12'(16 * r + 4), 32'(ring_base(r) >> 32));
      apb.write(REG_RING_SIZE + 12'(16 * r), ring_log2[r] | (ring_weight[r] << 8));
      ring_tail[r] = 0;
      ring_out[r]  = 0;
    end
    mem.fill(CPL_BASE, cpl_size() * CPL_BYTES, 8'h00);
    axi.allow_writes(CPL_BASE, cpl_size() * CPL_BYTES);
    apb.write(REG_CPL_BASE_LO, CPL_BASE[31:0]);
    apb.write(REG_CPL_BASE_HI, 32'(CPL_BASE >> 32));
    apb.write(REG_CPL_SIZE, cpl_log2);
    apb.write(REG_CPL_HEAD, 0);
    cpl_head  = 0;
    cpl_phase = 1;
    apb.write(REG_IRQ_COAL, (irq_coal_count & 8'hFF) | (irq_coal_timeout << 8));
    apb.write(REG_IRQ_ENABLE, (1 << IRQ_CPL) | (1 << IRQ_ERR));
    if (suspend_defined) begin
      apb.write(REG_OPCODE + 12'(4 * OPC_SUSPEND), 32'(suspend_opc) | (1 << 8));
      apb.write(REG_OPCODE + 12'(4 * OPC_RESUME), 32'(resume_opc) | (1 << 8));
    end
    foreach (opc_entries[i]) apb.write(REG_OPCODE + 12'(4 * i), opc_entries[i]);
    if (retry_defined) begin
      apb.write(REG_RETRY_FEAT, 32'(retry_feat_addr) | (1 << 8));
      apb.write(REG_RETRY_DEFAULT, retry_default);
      for (int unsigned i = 0; i < 16; i++) apb.write(REG_RETRY_TABLE + 12'(4 * i), retry_table[i]);
      // The scoreboard's retry-step check reads the same settings.
      sb.retry_feat_addr = retry_feat_addr;
      sb.retry_default   = retry_default;
      sb.retry_table     = retry_table;
    end
    apb.write(REG_CTRL,
              (1 << CTRL_ENABLE) | (32'(scramble_en) << CTRL_SCRAMBLE) |
                        (32'(suspend_en) << CTRL_SUSPEND) | (32'(poll_rb) << CTRL_POLL_RB));
    reaper_on = 1;
  endtask

  // Forget ring and tag state after a reset of the block.
  function void reset_state();
    resets_seen++;
    tag_used.delete();
    tag_unwritten.delete();
    model.tag_busy.delete();
    foreach (ring_tail[r]) begin
      ring_tail[r] = 0;
      ring_out[r] = 0;
      doorbell_owed[r] = 0;
    end
    sb.pending.delete();
  endfunction

  // ---------------------------------------------------------------------------------------
  // Host buffers and scatter lists.
  // ---------------------------------------------------------------------------------------
  function longint unsigned alloc_pages(int unsigned pages_4k);
    longint unsigned a;
    a = data_next;
    data_next += longint'(pages_4k + ($urandom % 2)) * 4096;
    return a;
  endfunction

  // Scatter list of total bytes: pieces of at most 4 KiB, at most eight, each in its own
  // 4 KiB page at a random granule offset that keeps it inside the page.
  function void make_sgl(idn_cmd c, int unsigned total, bit simple = 0);
    int unsigned pieces[$];
    int unsigned left;
    left = total;
    while (left > 0) begin
      int unsigned len;
      len = (left > 4096) ? 4096 : left;
      if (!simple && (total / 4096 + 1 + pieces.size()) < SG_SEGMENTS && ($urandom % 3) == 0) begin
        len = GRANULE_BYTES * (1 + $urandom % (len / GRANULE_BYTES));
      end
      pieces.push_back(len);
      left -= len;
    end
    if (pieces.size() > SG_SEGMENTS) idn_dv_log::error("fw: scatter list needs over 8 segments");
    c.seg_count = pieces.size();
    foreach (c.seg_addr[i]) begin
      c.seg_addr[i] = 0;
      c.seg_len[i]  = 0;
    end
    foreach (pieces[i]) begin
      int unsigned room;
      int unsigned off;
      room = (4096 - pieces[i]) / GRANULE_BYTES;
      off = simple ? 0 : GRANULE_BYTES * ($urandom % (room + 1));
      c.seg_addr[i] = alloc_pages(1) + off;
      c.seg_len[i] = pieces[i];
    end
  endfunction

  function int unsigned data_bytes(idn_cmd c);
    return $countones(c.mask) * (c.raw ? SLOT_BYTES : SECTOR_BYTES) +
        (c.has_meta() ? $countones(c.mask) * GRANULE_BYTES : 0);
  endfunction

  function void fill_random(idn_cmd c);
    for (int unsigned i = 0; i < c.sg_total(); i++) mem.write8(c.sg_addr(i), 8'($urandom));
  endfunction

  function void fill_pattern(idn_cmd c, byte unsigned value);
    for (int unsigned i = 0; i < c.sg_total(); i++) mem.write8(c.sg_addr(i), value);
    c.fill_value = int'(value);
    c.fill_count = (c.seg_count < SG_SEGMENTS) ? c.seg_count : SG_SEGMENTS;
    for (int unsigned i = 0; i < c.fill_count; i++) begin
      c.fill_addr[i] = c.seg_addr[i];
      c.fill_len[i]  = c.seg_len[i];
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Posting.
  // ---------------------------------------------------------------------------------------
  task alloc_tag(idn_cmd c);
    forever begin
      int unsigned start;
      start = $urandom % NUM_TAGS;
      for (int unsigned i = 0; i < NUM_TAGS; i++) begin
        int unsigned t;
        t = (start + i) % NUM_TAGS;
        if (!tag_used.exists(t) && !tag_unwritten.exists(t)) begin
          tag_used[t] = 1;
          c.tag = t;
          return;
        end
      end
      ring_owed_doorbells();
      @(negedge apb.vif.clk);
    end
  endtask

  task ring_owed_doorbells();
    for (int unsigned r = 0; r < 4; r++) if (doorbell_owed[r]) ring_doorbell(r);
  endtask

  task post(idn_cmd c, int unsigned ring, bit doorbell = 1);
    desc_t d;
    longint unsigned a;
    if (c.auto_tag) alloc_tag(c);
    while (ring_out[ring] >= ring_size(
        ring
    ) - 1) begin
      ring_owed_doorbells();
      @(negedge apb.vif.clk);
    end
    c.ring = ring;
    c.index = ring_tail[ring];
    c.posted_at = $realtime;
    c.posted_cycle = core_cycle;
    if (idn_dv_log::verbose())
      idn_dv_log::note($sformatf(
                       "post tag %0d op %s die %0d block %0d page %0d ring %0d cycle %0d",
                       c.tag,
                       desc_op_e'(c.opcode),
                       c.die,
                       c.block,
                       c.page,
                       ring,
                       core_cycle
                       ));
    model.predict(c);
    // A descriptor that fails validation moves no host data: its buffer is not opened for
    // writes, so the AXI memory reports any write to it.
    if (c.opcode == DESC_OP_READ && !c.exp_rejected) begin
      for (int unsigned i = 0; i < c.seg_count && i < SG_SEGMENTS; i++)
      axi.allow_writes(c.seg_addr[i], c.seg_len[i]);
    end
    sb.posted(c);
    d = c.pack();
    a = ring_base(ring) + DESC_BYTES * c.index;
    for (int unsigned k = 0; k < DESC_BYTES; k++) mem.write8(a + k, d[8*k+:8]);
    ring_tail[ring] = (ring_tail[ring] + 1) % ring_size(ring);
    ring_out[ring]++;
    n_posted++;
    if (doorbell) ring_doorbell(ring);
    else doorbell_owed[ring] = 1;
  endtask

  task ring_doorbell(int unsigned ring);
    doorbell_owed[ring] = 0;
    apb.write(REG_RING_DOORBELL + 12'(16 * ring), ring_tail[ring]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Completions.
  // ---------------------------------------------------------------------------------------
  task reaper();
    forever begin
      int unsigned got;
      int unsigned freed[$];
      int unsigned resets0;
      // One wake-up per poll: reap_interval host cycles.
      @(negedge apb.vif.clk);
      if (reap_interval > 1) #(HOST_PERIOD * (reap_interval - 1));
      if (!reaper_on) continue;
      got = 0;
      freed.delete();
      resets0 = resets_seen;
      forever begin
        cpl_t cp;
        longint unsigned a;
        idn_cmd c;
        a = CPL_BASE + CPL_BYTES * cpl_head;
        for (int unsigned k = 0; k < CPL_BYTES; k++) cp[8*k+:8] = mem.read8(a + k);
        if (cp.phase != cpl_phase) break;
        tag_unwritten[int'(cp.tag)] = 1;
        c = sb.completion(cp, core_cycle);
        if (idn_dv_log::verbose())
          idn_dv_log::note($sformatf(
                           "completion tag %0d status %s die %0d cycles %0d",
                           cp.tag,
                           cpl_status_e'(cp.status),
                           c != null ? int'(c.die) : -1,
                           c != null ? core_cycle - c.posted_cycle : 0
                           ));
        if (c != null) begin
          bit validation_fail;
          // Validation statuses are 10h to 1Fh; execution statuses go on from 20h.
          validation_fail = c.st_allowed.size() == 1 && c.st_allowed[0] >= ST_BAD_OPCODE &&
              c.st_allowed[0] < ST_AXI_TIMEOUT;
          if (c.auto_tag) freed.push_back(c.tag);
          if (!validation_fail) model.release_tag(c.tag);
          if (ring_out[c.ring] > 0) ring_out[c.ring]--;
        end
        n_reaped++;
        got++;
        cpl_head = (cpl_head + 1) % cpl_size();
        if (cpl_head == 0) begin
          cpl_phase = !cpl_phase;
          cpl_wraps++;
          if (cov != null) cov.sample_event(idn_coverage::EV_CPL_WRAP);
        end
      end
      if (got != 0) apb.write(REG_CPL_HEAD, cpl_head);
      // The tags are handed out again only after the head write: until the block has
      // taken it, each completion sits in [REG_CPL_HEAD, tail), where an abort of its tag
      // (one written for the tag's next command) is late, neither applied nor held. The
      // APB driver serializes callers, so another process's REG_ABORT can win the bus
      // while this write waits. A reset during the write has forgotten every tag already.
      if (resets_seen == resets0) foreach (freed[i]) tag_used.delete(freed[i]);
      tag_unwritten.delete();
    end
  endtask

  task irq_monitor();
    bit last_cpl;
    bit last_err;
    last_cpl = 0;
    last_err = 0;
    forever begin
      @(irq_vif.irq_cpl or irq_vif.irq_err);
      if (irq_vif.irq_cpl === 1'b1 && !last_cpl) begin
        irq_cpl_edges++;
        if (cov != null) cov.sample_event(idn_coverage::EV_IRQ_CPL);
      end
      if (irq_vif.irq_err === 1'b1 && !last_err) begin
        irq_err_edges++;
        if (cov != null) cov.sample_event(idn_coverage::EV_IRQ_ERR);
      end
      last_cpl = (irq_vif.irq_cpl === 1'b1);
      last_err = (irq_vif.irq_err === 1'b1);
    end
  endtask

  function int unsigned outstanding();
    return sb.pending.size();
  endfunction

  // Waits until every posted command has completed, or max_cycles host cycles.
  task wait_idle(int unsigned max_cycles, string what = "");
    int unsigned n;
    n = 0;
    ring_owed_doorbells();
    while (sb.pending.size() != 0 && n < max_cycles) begin
      #(HOST_PERIOD * 16);
      n += 16;
    end
    if (sb.pending.size() != 0) begin
      int unsigned k;
      idn_dv_log::error($sformatf(
                        "fw: %0d commands still pending after %0d host cycles %s",
                        sb.pending.size(),
                        max_cycles,
                        what
                        ));
      k = 0;
      foreach (sb.pending[i]) begin
        if (k < 8) idn_dv_log::info($sformatf("fw: pending: %s", sb.pending[i].describe()));
        k++;
      end
    end
  endtask

  task wait_cmd(idn_cmd c, int unsigned max_cycles);
    int unsigned n;
    n = 0;
    while (!c.done && n < max_cycles) begin
      #(HOST_PERIOD * 4);
      n += 4;
    end
    if (!c.done)
      idn_dv_log::error($sformatf(
                        "fw: %s not complete after %0d host cycles", c.describe(), max_cycles));
  endtask
endclass
