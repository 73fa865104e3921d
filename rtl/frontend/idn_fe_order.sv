// idn_fe_order: block order from acceptance. Every accepted read, program or erase is
// pending from its acceptance, and the pending commands of one die and block form a chain
// in acceptance order, kept per tag (successor, predecessor, head and youngest flags). A
// held command's scheduler command is parked (payload in the list RAM of idn_fe_schedq)
// and linked into its die's list once released: a read when every older command of its
// block is linked, a program or erase when it is the head. A program or erase leaves the
// chain at its link; a read stays until its tag is released (final completion, so no
// retry of it follows), which keeps younger programs and erases behind its retries while
// younger reads pass at its link. A command ended without a push leaves at its release; a
// held command that is stopped is linked at once and leaves (the list unit drops it).
// Pipeline: acceptance registered (cycle 1), address compare against every tag (cycle 2,
// registered), chain insert (cycle 3, before the command's first push can arrive); pushes
// and releases registered, decided the next cycle; a chain event is applied the cycle after.
// Parked commands whose hold ended are picked by a lowest-tag find over a registered
// vector (two cycles) and linked in cycles without a direct link. Resets are ordered
// against the other commands of their die by idn_fe_rstord (rst_pend_o: a reset pending).
// Handshakes: every input is a one-cycle event; link_valid_o is a one-cycle event (the list
// unit always takes it).
module idn_fe_order #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG   = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           TAG_W = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           DIE_W = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           BLK_W = idn_cfg_pkg::block_bits(CFG),
    localparam int unsigned           ND    = idn_cfg_pkg::num_dies(CFG)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Accepted commands (control unit, in its deciding cycle)
    input  logic                    acc_valid_i,
    input  logic [       TAG_W-1:0] acc_tag_i,
    input  logic [       DIE_W-1:0] acc_die_i,
    input  logic [       BLK_W-1:0] acc_block_i,
    input  logic                    acc_track_i,   // read, program or erase
    input  logic                    acc_read_i,    // read
    // Scheduler commands pushed by the flow (payload written into the list RAM)
    input  logic                    push_valid_i,
    input  logic [       TAG_W-1:0] push_tag_i,
    input  logic [       DIE_W-1:0] push_die_i,
    // Commands whose completion was queued (tag released)
    input  logic                    rel_valid_i,
    input  logic [       TAG_W-1:0] rel_tag_i,
    // Tag state
    input  logic [CFG.num_tags-1:0] stop_i,
    // Links into the per-die lists
    output logic                    link_valid_o,
    output logic [       TAG_W-1:0] link_tag_o,
    output logic [       DIE_W-1:0] link_die_o,
    // Per die: a reset accepted and not yet linked (no second reset of the die is accepted)
    output logic [          ND-1:0] rst_pend_o,
    // Status
    output logic                    idle_o
);

  localparam int unsigned NT = CFG.num_tags;

  // Bit b of every tag number, as a vector over the tags (the constants of the encoders).
  typedef logic [NT-1:0] tag_vec_t;
  function automatic tag_vec_t tag_bit_set(int unsigned b);
    tag_bit_set = '0;
    for (int unsigned t = 0; t < NT; t++) begin
      tag_bit_set[t] = ((t >> b) & 1) == 1;
    end
  endfunction

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_order: invalid configuration");
  end
  if ((1 << TAG_W) != NT) begin : gen_tag_check
    $error("idn_fe_order: the tag field must name exactly num_tags tags");
  end

  // Per-tag chain state. Control bits are reset; links and addresses are written before
  // they are read (a link only behind a valid flag, an address only under pend_q).
  logic [   NT-1:0] pend_q;  // in its chain: accepted, not yet left
  logic [   NT-1:0] held_q;  // not released: its link waits for an older command
  logic [   NT-1:0] head_q;  // oldest command of its chain
  logic [   NT-1:0] rd_q;  // a read
  logic [   NT-1:0] lnk_q;  // a read linked, in its chain until its tag is released
  logic [   NT-1:0] ready_q;  // pushed while held: payload parked in the list RAM
  logic [   NT-1:0] tail_q;  // youngest pending command of its block
  logic [   NT-1:0] succ_v_q;  // a younger command of its block follows
  logic [TAG_W-1:0] succ_q                                                          [NT];
  logic [TAG_W-1:0] pred_q                                                          [NT];
  logic [DIE_W-1:0] adie_q                                                          [NT];
  logic [BLK_W-1:0] ablk_q                                                          [NT];

  // Acceptance pipeline
  logic             a1_valid_q;
  logic [TAG_W-1:0] a1_tag_q;
  logic [DIE_W-1:0] a1_die_q;
  logic [BLK_W-1:0] a1_blk_q;
  logic             a1_rd_q;
  logic             a2_valid_q;
  logic             a2_rd_q;
  logic [TAG_W-1:0] a2_tag_q;
  logic [DIE_W-1:0] a2_die_q;
  logic [BLK_W-1:0] a2_blk_q;
  logic [   NT-1:0] match_q;
  logic [   NT-1:0] hit_vec;
  logic             hit_any;
  logic [TAG_W-1:0] hit_tag;
  logic             hit_lnk;
  logic             lv_hit;
  logic             acc_has_pred;
  logic             acc_pred_lnk;
  logic             acc_held;
  logic [TAG_W-1:0] acc_pred;

  // Registered pushes and releases
  logic             p_valid_q;
  logic [TAG_W-1:0] p_tag_q;
  logic [DIE_W-1:0] p_die_q;
  logic             r_valid_q;
  logic [TAG_W-1:0] r_tag_q;
  logic             p_held;
  logic             p_pend;
  logic             p_first;
  logic             p_stop;
  logic             direct;
  logic             park;
  logic             r_leave;

  // Die order of resets (idn_fe_rstord)
  logic [   NT-1:0] rw;
  logic             p_rw;
  logic             r_hold;
  logic             rl_req;
  logic [TAG_W-1:0] rl_tag;
  logic [DIE_W-1:0] rl_die;
  logic             rl_fire;
  logic             rs_idle;

  // Pick of parked commands whose hold ended
  logic [   NT-1:0] sc_vec;
  logic [   NT-1:0] sv_q;
  logic [   NT-1:0] sv_masked;
  logic [   NT-1:0] pick_oh;
  logic [TAG_W-1:0] pick_tag;
  logic [DIE_W-1:0] pick_die;
  logic             pk_valid_q;
  logic [TAG_W-1:0] pk_tag_q;
  logic [DIE_W-1:0] pk_die_q;
  logic [   NT-1:0] pk_oh_q;
  logic             pk_ok;
  logic             sc_fire;

  // Chain event, applied the cycle after the link or the release: an exit, or the first
  // link of a released read (it stays in its chain)
  logic             lv_valid_d;
  logic             lv_rdl_d;
  logic [TAG_W-1:0] lv_tag_d;
  logic             lv_valid_q;
  logic             lv_rdl_q;
  logic [TAG_W-1:0] lv_tag_q;
  logic             lv_exit;
  logic             lv_rdl;
  logic             lv_head;
  logic             lv_succ_rd;
  logic             lv_pred_lnk;
  logic             lv_sv;
  logic [TAG_W-1:0] lv_succ;
  logic [TAG_W-1:0] lv_pred;

  // ---------------------------------------------------------------------------------------
  // Acceptance: registered, compared with the address of every tag, then inserted.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
      a2_valid_q <= 1'b0;
      a1_rd_q    <= 1'b0;
      a2_rd_q    <= 1'b0;
    end else begin
      a1_valid_q <= acc_valid_i && acc_track_i;
      a2_valid_q <= a1_valid_q;
      a1_rd_q    <= acc_valid_i && acc_read_i;
      a2_rd_q    <= a1_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid_i) begin
      a1_tag_q <= acc_tag_i;
      a1_die_q <= acc_die_i;
      a1_blk_q <= acc_block_i;
    end
    if (a1_valid_q) begin
      a2_tag_q <= a1_tag_q;
      a2_die_q <= a1_die_q;
      a2_blk_q <= a1_blk_q;
    end
  end

  // Address compare: NT equality compares of DIE_W + BLK_W bits. Addresses of tags that
  // are not pending are stale; the insert masks them with tail_q (a subset of pend_q).
  always_ff @(posedge clk_i) begin
    if (a1_valid_q) begin
      for (int unsigned t = 0; t < NT; t++) begin
        match_q[t] <= (adie_q[t] == a1_die_q) && (ablk_q[t] == a1_blk_q);
      end
    end
  end

  // The youngest pending command of the block, one-hot (at most one tail per block), and
  // whether it is a linked read (AND-OR over the one-hot vector).
  assign hit_vec = match_q & tail_q;
  assign hit_any = (hit_vec != '0);
  assign hit_lnk = ((hit_vec & lnk_q) != '0);

  // AND-OR encoder: each tag bit is one OR reduction of the one-hot bits of the tags that
  // have it set, a balanced tree rather than a chain through every tag.
  for (genvar b = 0; b < TAG_W; b++) begin : gen_hit_tag
    localparam tag_vec_t BIT_SET = tag_bit_set(b);
    assign hit_tag[b] = |(hit_vec & BIT_SET);
  end

  // An insert behind a tail with a chain event in the same cycle: a tail that was the head
  // and leaves makes the new command the head; a tail that is spliced out leaves it behind
  // the tail's predecessor; a tail read linked in this cycle counts as linked. The new
  // command is held unless it is the head, or a read that follows a linked read.
  assign lv_hit       = hit_any && lv_valid_q && (hit_tag == lv_tag_q);
  assign acc_has_pred = hit_any && !(lv_hit && lv_exit && lv_head);
  assign acc_pred     = (lv_hit && lv_exit) ? lv_pred : hit_tag;
  assign acc_pred_lnk = lv_hit ? (lv_rdl || lv_pred_lnk) : hit_lnk;
  assign acc_held     = acc_has_pred && !(a2_rd_q && acc_pred_lnk);

  // ---------------------------------------------------------------------------------------
  // Pushes and releases, registered (the payload is written into the list RAM at the push)
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      p_valid_q <= push_valid_i;
      r_valid_q <= rel_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      p_tag_q <= push_tag_i;
      p_die_q <= push_die_i;
    end
    if (rel_valid_i) begin
      r_tag_q <= rel_tag_i;
    end
  end

  // A push of a command that is not held (also a retry, whose read is linked already, or
  // a reset, never pending) links at once; a held command that is stopped links too, to be
  // dropped by the list unit. Only a pending command's first link is a chain event.
  assign p_held  = held_q[p_tag_q];
  assign p_pend  = pend_q[p_tag_q];
  assign p_first = p_pend && !lnk_q[p_tag_q];
  assign p_stop  = stop_i[p_tag_q];
  // Held also while younger than a pending reset of its die (rw); a reset's own push is
  // parked in idn_fe_rstord while older commands of its die are not yet linked (r_hold).
  assign p_rw    = rw[p_tag_q];
  assign direct  = p_valid_q && (!(p_held || p_rw || r_hold) || p_stop);
  assign park    = p_valid_q && (p_held || p_rw) && !p_stop;
  // A pending command released: a read at its final completion, or a command that ended
  // without a link (a program stopped before its push). A parked command is released only
  // when its record was lost (its tag stopped and held): its payload is still parked, so it
  // leaves at its link instead, which the stop makes immediate, and the list unit drops it
  // with its NST_ABORTED event; a release here would leave the payload behind unlinked.
  assign r_leave = r_valid_q && pend_q[r_tag_q] && !ready_q[r_tag_q];

  // ---------------------------------------------------------------------------------------
  // Parked commands whose hold ended (or that were stopped): lowest tag first, picked from
  // a registered vector and checked again in the cycle they link. The tag in the pick
  // register is masked from the next pick, so a burst links one command per cycle.
  // ---------------------------------------------------------------------------------------
  assign sc_vec    = ready_q & (~(held_q | rw) | stop_i);
  assign sv_masked = sv_q & ~pk_oh_q;
  assign pick_oh   = sv_masked & (~sv_masked + 1'b1);

  // AND-OR selects of the picked tag and its die, one OR reduction per output bit.
  logic [DIE_W-1:0][NT-1:0] adie_bits;  // adie_q by die bit, a vector over the tags

  always_comb begin : proc_adie_bits
    for (int unsigned d = 0; d < DIE_W; d++) begin
      for (int unsigned t = 0; t < NT; t++) begin
        adie_bits[d][t] = adie_q[t][d];
      end
    end
  end

  for (genvar b = 0; b < TAG_W; b++) begin : gen_pick_tag
    localparam tag_vec_t BIT_SET = tag_bit_set(b);
    assign pick_tag[b] = |(pick_oh & BIT_SET);
  end

  for (genvar d = 0; d < DIE_W; d++) begin : gen_pick_die
    assign pick_die[d] = |(pick_oh & adie_bits[d]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sv_q       <= '0;
      pk_valid_q <= 1'b0;
      pk_oh_q    <= '0;
    end else begin
      sv_q       <= sc_vec;
      pk_valid_q <= (sv_masked != '0);
      pk_oh_q    <= pick_oh;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sv_masked != '0) begin
      pk_tag_q <= pick_tag;
      pk_die_q <= pick_die;
    end
  end

  // A picked command links only in a cycle without a direct link (one link per cycle)
  // and without a release of a pending command (one chain exit per cycle).
  assign pk_ok        = pk_valid_q && ready_q[pk_tag_q] &&
                        (!(held_q[pk_tag_q] || rw[pk_tag_q]) || stop_i[pk_tag_q]);
  assign sc_fire = pk_ok && !direct && !r_leave;
  // A parked reset links in a cycle without another link (it is no chain event).
  assign rl_fire = rl_req && !direct && !sc_fire;

  assign link_valid_o = direct || sc_fire || rl_fire;
  assign link_tag_o = direct ? p_tag_q : (sc_fire ? pk_tag_q : rl_tag);
  assign link_die_o = direct ? p_die_q : (sc_fire ? pk_die_q : rl_die);

  // ---------------------------------------------------------------------------------------
  // Die order of resets: a reset waits for the older commands of its die to be linked (or
  // to leave their chains), the younger ones wait for the reset's link.
  // ---------------------------------------------------------------------------------------
  idn_fe_rstord #(
      .CFG(CFG)
  ) u_rstord (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_valid_i (acc_valid_i && !acc_track_i),
      .rst_tag_i   (acc_tag_i),
      .rst_die_i   (acc_die_i),
      .trk_valid_i (a2_valid_q),
      .trk_tag_i   (a2_tag_q),
      .trk_die_i   (a2_die_q),
      .ev_valid_i  (lv_valid_q),
      .ev_tag_i    (lv_tag_q),
      .ev_die_i    (adie_q[lv_tag_q]),
      .push_valid_i(p_valid_q && !p_pend),
      .push_tag_i  (p_tag_q),
      .push_die_i  (p_die_q),
      .push_hold_o (r_hold),
      .link_valid_i(link_valid_o),
      .link_tag_i  (link_tag_o),
      .tag_die_i   (adie_q),
      .stop_i      (stop_i),
      .link_req_o  (rl_req),
      .link_tag_o  (rl_tag),
      .link_die_o  (rl_die),
      .link_gnt_i  (rl_fire),
      .wait_o      (rw),
      .rst_pend_o  (rst_pend_o),
      .idle_o      (rs_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Chain event of the command linked or released in this cycle, applied the next cycle:
  // the first link of a released read marks it linked (it stays in its chain); any other
  // first link (a program or erase, or a held command that is stopped) and the release of
  // a pending command are exits.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_leave
    lv_valid_d = 1'b0;
    lv_rdl_d   = 1'b0;
    lv_tag_d   = p_tag_q;
    if (direct && p_first) begin
      lv_valid_d = 1'b1;
      lv_rdl_d   = rd_q[p_tag_q] && !p_held;
    end else if (r_leave) begin
      lv_valid_d = 1'b1;
      lv_tag_d   = r_tag_q;
    end else if (sc_fire) begin
      lv_valid_d = 1'b1;
      lv_rdl_d   = rd_q[pk_tag_q] && !held_q[pk_tag_q];
      lv_tag_d   = pk_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lv_valid_q <= 1'b0;
      lv_rdl_q   <= 1'b0;
    end else begin
      lv_valid_q <= lv_valid_d;
      lv_rdl_q   <= lv_valid_d && lv_rdl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lv_valid_d) begin
      lv_tag_q <= lv_tag_d;
    end
  end

  assign lv_exit     = lv_valid_q && !lv_rdl_q;
  assign lv_rdl      = lv_valid_q && lv_rdl_q;
  assign lv_head     = head_q[lv_tag_q];
  assign lv_sv       = succ_v_q[lv_tag_q];
  assign lv_succ     = succ_q[lv_tag_q];
  assign lv_pred     = pred_q[lv_tag_q];
  assign lv_succ_rd  = rd_q[lv_succ];
  assign lv_pred_lnk = lnk_q[lv_pred];

  // ---------------------------------------------------------------------------------------
  // State updates. In one cycle: at most one chain event (lv), one insert (a2), one park
  // and one pick link. The event is applied first; the insert's writes to the predecessor
  // come last and win (see lv_hit).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q   <= '0;
      held_q   <= '0;
      head_q   <= '0;
      rd_q     <= '0;
      lnk_q    <= '0;
      ready_q  <= '0;
      tail_q   <= '0;
      succ_v_q <= '0;
    end else begin
      if (park) begin
        ready_q[p_tag_q] <= 1'b1;
      end
      if (sc_fire) begin
        ready_q[pk_tag_q] <= 1'b0;
      end
      if (lv_rdl) begin
        // A read linked: a younger read that follows it is released (reads of a block pass
        // each other on the die); a younger program or erase stays held.
        lnk_q[lv_tag_q] <= 1'b1;
        if (lv_sv && lv_succ_rd) begin
          held_q[lv_succ] <= 1'b0;
        end
      end
      if (lv_exit) begin
        pend_q[lv_tag_q]  <= 1'b0;
        tail_q[lv_tag_q]  <= 1'b0;
        held_q[lv_tag_q]  <= 1'b0;
        head_q[lv_tag_q]  <= 1'b0;
        lnk_q[lv_tag_q]   <= 1'b0;
        ready_q[lv_tag_q] <= 1'b0;
        if (lv_head) begin
          // The head left: its successor becomes the head, released.
          if (lv_sv) begin
            head_q[lv_succ] <= 1'b1;
            held_q[lv_succ] <= 1'b0;
          end
        end else if (!lv_sv) begin
          // A tail that is not the head left: its predecessor is the youngest again.
          succ_v_q[lv_pred] <= 1'b0;
          tail_q[lv_pred]   <= 1'b1;
        end else if (lv_succ_rd && lv_pred_lnk) begin
          // Spliced out from the middle: a read that now follows a linked read is released.
          held_q[lv_succ] <= 1'b0;
        end
      end
      if (a2_valid_q) begin
        pend_q[a2_tag_q]   <= 1'b1;
        tail_q[a2_tag_q]   <= 1'b1;
        held_q[a2_tag_q]   <= acc_held;
        head_q[a2_tag_q]   <= !acc_has_pred;
        rd_q[a2_tag_q]     <= a2_rd_q;
        lnk_q[a2_tag_q]    <= 1'b0;
        ready_q[a2_tag_q]  <= 1'b0;
        succ_v_q[a2_tag_q] <= 1'b0;
        if (acc_has_pred) begin
          tail_q[acc_pred]   <= 1'b0;
          succ_v_q[acc_pred] <= 1'b1;
        end
      end
    end
  end

  // Links and addresses (datapath).
  always_ff @(posedge clk_i) begin
    if (lv_exit && !lv_head && lv_sv) begin
      // A command in the middle left: its successor follows its predecessor.
      succ_q[lv_pred] <= lv_succ;
      pred_q[lv_succ] <= lv_pred;
    end
    if (a2_valid_q) begin
      adie_q[a2_tag_q] <= a2_die_q;
      ablk_q[a2_tag_q] <= a2_blk_q;
      pred_q[a2_tag_q] <= acc_pred;
      if (acc_has_pred) begin
        succ_q[acc_pred] <= a2_tag_q;
      end
    end
  end

  assign idle_o = (pend_q == '0) && !a1_valid_q && !a2_valid_q && !p_valid_q && !r_valid_q &&
                  !lv_valid_q && rs_idle;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Reference of the ordering rules, by acceptance number (resets included): a command
  // that is linked for the first time and not stopped has no older live command of its die
  // and block (live: accepted, not yet linked or released); a program or erase linked so
  // has no older read of its block that is not yet released (a retry may still follow);
  // and no command is linked, unless stopped, while an older reset of its die is live.
  logic [     31:0] sh_cnt_q;
  logic [     31:0] sh_seq_q          [NT];
  logic [   NT-1:0] sh_live_q;
  logic [   NT-1:0] sh_rdnf_q;
  logic [   NT-1:0] sh_rst_q;
  logic [   NT-1:0] sh_pe_q;
  logic [DIE_W-1:0] sh_die_q          [NT];
  logic             sh_r_valid_q;
  logic [TAG_W-1:0] sh_r_tag_q;
  logic [DIE_W-1:0] sh_r_die_q;
  logic             sh_older_live;
  logic             sh_older_rdnf;
  logic             sh_older_rst;
  logic             sh_older_die_live;

  // Resets enter the reference at the same stage as the tracked commands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_r_valid_q <= 1'b0;
    end else begin
      sh_r_valid_q <= acc_valid_i && !acc_track_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid_i) begin
      sh_r_tag_q <= acc_tag_i;
      sh_r_die_q <= acc_die_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_cnt_q  <= '0;
      sh_live_q <= '0;
      sh_rdnf_q <= '0;
      sh_rst_q  <= '0;
      sh_pe_q   <= '0;
    end else begin
      if (link_valid_o) begin
        sh_live_q[link_tag_o] <= 1'b0;
        sh_rst_q[link_tag_o]  <= 1'b0;
        // A read first linked while stopped is dropped by the list unit: it never reaches
        // the die and no retry of it follows.
        if (sh_live_q[link_tag_o] && stop_i[link_tag_o]) begin
          sh_rdnf_q[link_tag_o] <= 1'b0;
        end
      end
      if (r_valid_q) begin
        sh_live_q[r_tag_q] <= 1'b0;
        sh_rdnf_q[r_tag_q] <= 1'b0;
        sh_rst_q[r_tag_q]  <= 1'b0;
      end
      if (a2_valid_q) begin
        sh_cnt_q            <= sh_cnt_q + 1;
        sh_seq_q[a2_tag_q]  <= sh_cnt_q;
        sh_die_q[a2_tag_q]  <= a2_die_q;
        sh_live_q[a2_tag_q] <= 1'b1;
        sh_rdnf_q[a2_tag_q] <= a2_rd_q;
        sh_pe_q[a2_tag_q]   <= !a2_rd_q;
      end else if (sh_r_valid_q) begin
        sh_cnt_q             <= sh_cnt_q + 1;
        sh_seq_q[sh_r_tag_q] <= sh_cnt_q;
        sh_die_q[sh_r_tag_q] <= sh_r_die_q;
        sh_rst_q[sh_r_tag_q] <= 1'b1;
        sh_pe_q[sh_r_tag_q]  <= 1'b0;
      end
    end
  end

  always_comb begin : proc_sh_older
    sh_older_live = 1'b0;
    sh_older_rdnf = 1'b0;
    sh_older_rst = 1'b0;
    sh_older_die_live = 1'b0;
    for (int unsigned t = 0; t < NT; t++) begin
      if ((TAG_W'(t) != link_tag_o) && (sh_seq_q[t] < sh_seq_q[link_tag_o])) begin
        sh_older_die_live = sh_older_die_live ||
                            (sh_live_q[t] && (sh_die_q[t] == sh_die_q[link_tag_o]));
        if ((adie_q[t] == adie_q[link_tag_o]) && (ablk_q[t] == ablk_q[link_tag_o])) begin
          sh_older_live = sh_older_live || sh_live_q[t];
          sh_older_rdnf = sh_older_rdnf || sh_rdnf_q[t];
        end
        sh_older_rst = sh_older_rst || (sh_rst_q[t] && (sh_die_q[t] == sh_die_q[link_tag_o]));
      end
    end
  end

  // Ordering rules: block order, programs and erases behind the final completion of older
  // reads, commands of a die behind an older reset of the die
  assert_no_link_past_older_command_of_block :
  assert property (@(posedge clk_i)
    (link_valid_o && sh_live_q[link_tag_o] && !stop_i[link_tag_o]) |-> !sh_older_live);
  assert_no_program_or_erase_before_older_read_final :
  assert property (@(posedge clk_i)
    (link_valid_o && sh_live_q[link_tag_o] && sh_pe_q[link_tag_o] && !stop_i[link_tag_o])
      |-> !sh_older_rdnf);
  assert_no_link_past_older_reset_of_die :
  assert property (@(posedge clk_i)
    (link_valid_o && sh_live_q[link_tag_o] && !stop_i[link_tag_o]) |-> !sh_older_rst);
  assert_no_reset_link_past_older_command_of_die :
  assert property (@(posedge clk_i)
    (link_valid_o && sh_rst_q[link_tag_o] && !stop_i[link_tag_o]) |-> !sh_older_die_live);

  // Chain bookkeeping
  assert_held_command_links_only_when_stopped :
  assert property (@(posedge clk_i)
    (link_valid_o && pend_q[link_tag_o] && (held_q[link_tag_o] || rw[link_tag_o]))
      |-> stop_i[link_tag_o]);
  assert_reset_wait_only_on_pending :
  assert property (@(posedge clk_i) (rw & ~pend_q) == '0);
  assert_one_tail_per_block :
  assert property (@(posedge clk_i) a2_valid_q |-> $onehot0(hit_vec));
  assert_insert_of_free_tag :
  assert property (@(posedge clk_i) a2_valid_q |-> !pend_q[a2_tag_q]);
  assert_acceptances_apart :
  assert property (@(posedge clk_i) a1_valid_q |-> !a2_valid_q);
  assert_push_after_insert :
  assert property (@(posedge clk_i)
    p_valid_q |-> !(a2_valid_q && (a2_tag_q == p_tag_q)) && !(a1_valid_q && (a1_tag_q == p_tag_q)));
  assert_push_and_release_apart :
  assert property (@(posedge clk_i) !(p_valid_q && r_valid_q));
  assert_parked_command_released_only_stopped :
  assert property (@(posedge clk_i) (r_valid_q && ready_q[r_tag_q]) |-> stop_i[r_tag_q]);
  assert_park_of_pending_command :
  assert property (@(posedge clk_i) park |-> p_pend && !ready_q[p_tag_q]);
  assert_exit_of_pending_command :
  assert property (@(posedge clk_i) lv_valid_q |-> pend_q[lv_tag_q]);
  assert_read_link_of_unlinked_released_read :
  assert property (@(posedge clk_i)
    lv_rdl |-> rd_q[lv_tag_q] && !lnk_q[lv_tag_q] && !held_q[lv_tag_q]);
  assert_non_head_has_pending_predecessor :
  assert property (@(posedge clk_i)
    (lv_valid_q && !lv_head)
      |-> pend_q[lv_pred] && succ_v_q[lv_pred] && (succ_q[lv_pred] == lv_tag_q));
  // Linked commands in a chain are reads, and only behind linked reads: a linked read's
  // predecessor is a linked read, so younger reads are released only behind linked ones.
  assert_linked_is_read :
  assert property (@(posedge clk_i) (lnk_q & ~rd_q) == '0);
  assert_linked_read_follows_linked_read :
  assert property (@(posedge clk_i) (lv_rdl && !lv_head) |-> lnk_q[lv_pred]);
  // A program or erase is released only as the head of its chain.
  assert_program_or_erase_released_as_head :
  assert property (@(posedge clk_i)
    (link_valid_o && pend_q[link_tag_o] && !rd_q[link_tag_o] && !stop_i[link_tag_o])
      |-> head_q[link_tag_o]);
  assert_head_not_held :
  assert property (@(posedge clk_i) (head_q & held_q) == '0);
  assert_head_is_pending :
  assert property (@(posedge clk_i) (head_q & ~pend_q) == '0);
  assert_linked_is_pending :
  assert property (@(posedge clk_i) (lnk_q & ~pend_q) == '0);
  // The exit of a pending command happens once: a released tag is no longer pending, so a
  // later release of it (a read ended after a stopped early link) leaves nothing.
  assert_retry_push_of_linked_read_only :
  assert property (@(posedge clk_i)
    (p_valid_q && p_pend && lnk_q[p_tag_q]) |-> rd_q[p_tag_q] && !p_held);
  assert_pick_onehot :
  assert property (@(posedge clk_i) $onehot0(pick_oh));
  assert_ready_is_pending :
  assert property (@(posedge clk_i) (ready_q & ~pend_q) == '0);
  assert_tail_is_pending :
  assert property (@(posedge clk_i) (tail_q & ~pend_q) == '0);
  assert_held_is_pending :
  assert property (@(posedge clk_i) (held_q & ~pend_q) == '0);
`endif

endmodule
