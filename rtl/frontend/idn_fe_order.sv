// idn_fe_order: block order from acceptance. Every accepted read, program or erase is
// pending from its acceptance until it is linked into its die's scheduler-command list
// (idn_fe_schedq), and the pending commands of one die and block form a chain in
// acceptance order, kept per tag (successor, predecessor, youngest-of-its-block flag). A
// command whose chain has an older pending command is held: its scheduler command, when the
// flow pushes it, is parked (the payload is already in the list unit's RAM) and linked only
// once every older command of its block has left the chain, so a program waiting for its
// host data and encoding holds back the younger commands of its block and only those.
// A command leaves the chain when it is linked, or when it ends without a scheduler
// command (a program stopped before its push); a held command that is stopped is linked at
// once (the list unit drops it, it never reaches the scheduler). Resets are not ordered.
// Pipeline: acceptance registered (cycle 1), address compare against every tag (cycle 2,
// registered), chain insert (cycle 3, before the command's first push can arrive); pushes
// and releases registered, decided the next cycle; a chain exit is applied the cycle after.
// Parked commands whose hold ended are picked by a lowest-tag find over a registered
// vector (two cycles) and linked in cycles without a direct link.
// Handshakes: every input is a one-cycle event; link_valid_o is a one-cycle event (the list
// unit always takes it).
module idn_fe_order #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG   = idn_cfg_pkg::CFG_DATACENTER,
    localparam int unsigned           TAG_W = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned           DIE_W = idn_cfg_pkg::die_bits(CFG),
    localparam int unsigned           BLK_W = idn_cfg_pkg::block_bits(CFG)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Accepted commands (control unit, in its deciding cycle)
    input  logic                    acc_valid_i,
    input  logic [       TAG_W-1:0] acc_tag_i,
    input  logic [       DIE_W-1:0] acc_die_i,
    input  logic [       BLK_W-1:0] acc_block_i,
    input  logic                    acc_track_i,   // read, program or erase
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
    // Status
    output logic                    idle_o
);

  localparam int unsigned NT = CFG.num_tags;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_order: invalid configuration");
  end
  if ((1 << TAG_W) != NT) begin : gen_tag_check
    $error("idn_fe_order: the tag field must name exactly num_tags tags");
  end

  // Per-tag chain state. Control bits are reset; links and addresses are written before
  // they are read (a link only behind a valid flag, an address only under pend_q).
  logic [   NT-1:0] pend_q;  // accepted, not yet linked or ended
  logic [   NT-1:0] held_q;  // an older command of its block is pending
  logic [   NT-1:0] ready_q;  // pushed while held: payload parked in the list RAM
  logic [   NT-1:0] tail_q;  // youngest pending command of its block
  logic [   NT-1:0] succ_v_q;  // a younger command of its block follows
  logic [TAG_W-1:0] succ_q                                                        [NT];
  logic [TAG_W-1:0] pred_q                                                        [NT];
  logic [DIE_W-1:0] adie_q                                                        [NT];
  logic [BLK_W-1:0] ablk_q                                                        [NT];

  // Acceptance pipeline
  logic             a1_valid_q;
  logic [TAG_W-1:0] a1_tag_q;
  logic [DIE_W-1:0] a1_die_q;
  logic [BLK_W-1:0] a1_blk_q;
  logic             a2_valid_q;
  logic [TAG_W-1:0] a2_tag_q;
  logic [DIE_W-1:0] a2_die_q;
  logic [BLK_W-1:0] a2_blk_q;
  logic [   NT-1:0] match_q;
  logic [   NT-1:0] hit_vec;
  logic             hit_any;
  logic [TAG_W-1:0] hit_tag;
  logic             lv_hit;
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
  logic             p_stop;
  logic             direct;
  logic             park;
  logic             r_leave;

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

  // Chain exit, applied the cycle after the link or the release
  logic             lv_valid_d;
  logic [TAG_W-1:0] lv_tag_d;
  logic             lv_valid_q;
  logic [TAG_W-1:0] lv_tag_q;
  logic             lv_held;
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
    end else begin
      a1_valid_q <= acc_valid_i && acc_track_i;
      a2_valid_q <= a1_valid_q;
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

  // The youngest pending command of the block, one-hot (at most one tail per block).
  assign hit_vec = match_q & tail_q;
  assign hit_any = (hit_vec != '0);

  always_comb begin : proc_hit_tag
    hit_tag = '0;
    for (int unsigned t = 0; t < NT; t++) begin
      hit_tag = hit_tag | ({TAG_W{hit_vec[t]}} & TAG_W'(t));
    end
  end

  // An insert behind the tail that leaves the chain in the same cycle: a tail that was the
  // head leaves the new command alone (not held); a tail that is spliced out leaves the
  // new command behind the tail's predecessor.
  assign lv_hit   = hit_any && lv_valid_q && (hit_tag == lv_tag_q);
  assign acc_held = hit_any && !(lv_hit && !lv_held);
  assign acc_pred = (lv_hit && lv_held) ? lv_pred : hit_tag;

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

  // A push of a command that is not held (also a retry, or a reset, never pending) links
  // at once; a held command that is stopped links too, to be dropped by the list unit.
  assign p_held  = held_q[p_tag_q];
  assign p_pend  = pend_q[p_tag_q];
  assign p_stop  = stop_i[p_tag_q];
  assign direct  = p_valid_q && (!p_held || p_stop);
  assign park    = p_valid_q && p_held && !p_stop;
  // A pending command released without a link: a program stopped before its push.
  assign r_leave = r_valid_q && pend_q[r_tag_q];

  // ---------------------------------------------------------------------------------------
  // Parked commands whose hold ended (or that were stopped): lowest tag first, picked from
  // a registered vector and checked again in the cycle they link. The tag in the pick
  // register is masked from the next pick, so a burst links one command per cycle.
  // ---------------------------------------------------------------------------------------
  assign sc_vec    = ready_q & (~held_q | stop_i);
  assign sv_masked = sv_q & ~pk_oh_q;
  assign pick_oh   = sv_masked & (~sv_masked + 1'b1);

  always_comb begin : proc_pick
    pick_tag = '0;
    pick_die = '0;
    for (int unsigned t = 0; t < NT; t++) begin
      pick_tag = pick_tag | ({TAG_W{pick_oh[t]}} & TAG_W'(t));
      pick_die = pick_die | ({DIE_W{pick_oh[t]}} & adie_q[t]);
    end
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
  assign pk_ok        = pk_valid_q && ready_q[pk_tag_q] && (!held_q[pk_tag_q] || stop_i[pk_tag_q]);
  assign sc_fire      = pk_ok && !direct && !r_leave;

  assign link_valid_o = direct || sc_fire;
  assign link_tag_o   = direct ? p_tag_q : pk_tag_q;
  assign link_die_o   = direct ? p_die_q : pk_die_q;

  // ---------------------------------------------------------------------------------------
  // Chain exit: the command linked or released in this cycle leaves its chain next cycle.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_leave
    lv_valid_d = 1'b0;
    lv_tag_d   = p_tag_q;
    if (direct && p_pend) begin
      lv_valid_d = 1'b1;
    end else if (r_leave) begin
      lv_valid_d = 1'b1;
      lv_tag_d   = r_tag_q;
    end else if (sc_fire) begin
      lv_valid_d = 1'b1;
      lv_tag_d   = pk_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lv_valid_q <= 1'b0;
    end else begin
      lv_valid_q <= lv_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lv_valid_d) begin
      lv_tag_q <= lv_tag_d;
    end
  end

  assign lv_held = held_q[lv_tag_q];
  assign lv_sv   = succ_v_q[lv_tag_q];
  assign lv_succ = succ_q[lv_tag_q];
  assign lv_pred = pred_q[lv_tag_q];

  // ---------------------------------------------------------------------------------------
  // State updates. In one cycle: at most one chain exit (lv), one insert (a2), one park
  // and one pick link. The exit is applied first; the insert's writes to the predecessor
  // come last and win (see lv_hit).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q   <= '0;
      held_q   <= '0;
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
      if (lv_valid_q) begin
        pend_q[lv_tag_q]  <= 1'b0;
        tail_q[lv_tag_q]  <= 1'b0;
        held_q[lv_tag_q]  <= 1'b0;
        ready_q[lv_tag_q] <= 1'b0;
        if (!lv_held) begin
          // The head left: its successor becomes the head.
          if (lv_sv) begin
            held_q[lv_succ] <= 1'b0;
          end
        end else if (!lv_sv) begin
          // A held tail left: its predecessor is the youngest again.
          succ_v_q[lv_pred] <= 1'b0;
          tail_q[lv_pred]   <= 1'b1;
        end
      end
      if (a2_valid_q) begin
        pend_q[a2_tag_q]   <= 1'b1;
        tail_q[a2_tag_q]   <= 1'b1;
        held_q[a2_tag_q]   <= acc_held;
        ready_q[a2_tag_q]  <= 1'b0;
        succ_v_q[a2_tag_q] <= 1'b0;
        if (acc_held) begin
          tail_q[acc_pred]   <= 1'b0;
          succ_v_q[acc_pred] <= 1'b1;
        end
      end
    end
  end

  // Links and addresses (datapath).
  always_ff @(posedge clk_i) begin
    if (lv_valid_q && lv_held && lv_sv) begin
      // A held command in the middle left: its successor follows its predecessor.
      succ_q[lv_pred] <= lv_succ;
      pred_q[lv_succ] <= lv_pred;
    end
    if (a2_valid_q) begin
      adie_q[a2_tag_q] <= a2_die_q;
      ablk_q[a2_tag_q] <= a2_blk_q;
      pred_q[a2_tag_q] <= acc_pred;
      if (acc_held) begin
        succ_q[acc_pred] <= a2_tag_q;
      end
    end
  end

  assign idle_o = (pend_q == '0) && !a1_valid_q && !a2_valid_q && !p_valid_q && !r_valid_q &&
                  !lv_valid_q;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Reference of the ordering invariant, by acceptance number: a command that is linked
  // and not stopped has no older live command of its die and block (live: accepted, not
  // yet linked or released).
  logic [  31:0] sh_cnt_q;
  logic [  31:0] sh_seq_q      [NT];
  logic [NT-1:0] sh_live_q;
  logic          sh_older_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_cnt_q  <= '0;
      sh_live_q <= '0;
    end else begin
      if (link_valid_o) begin
        sh_live_q[link_tag_o] <= 1'b0;
      end
      if (r_valid_q) begin
        sh_live_q[r_tag_q] <= 1'b0;
      end
      if (a2_valid_q) begin
        sh_cnt_q            <= sh_cnt_q + 1;
        sh_seq_q[a2_tag_q]  <= sh_cnt_q;
        sh_live_q[a2_tag_q] <= 1'b1;
      end
    end
  end

  always_comb begin : proc_sh_older
    sh_older_live = 1'b0;
    for (int unsigned t = 0; t < NT; t++) begin
      if (sh_live_q[t] && (TAG_W'(t) != link_tag_o) && (adie_q[t] == adie_q[link_tag_o]) &&
          (ablk_q[t] == ablk_q[link_tag_o]) && (sh_seq_q[t] < sh_seq_q[link_tag_o])) begin
        sh_older_live = 1'b1;
      end
    end
  end

  // Ordering invariant and chain bookkeeping
  assert_no_link_past_older_command_of_block :
  assert property (@(posedge clk_i)
    (link_valid_o && sh_live_q[link_tag_o] && !stop_i[link_tag_o]) |-> !sh_older_live);
  assert_held_command_links_only_when_stopped :
  assert property (@(posedge clk_i)
    (link_valid_o && pend_q[link_tag_o] && held_q[link_tag_o]) |-> stop_i[link_tag_o]);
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
  assert_parked_command_not_released :
  assert property (@(posedge clk_i) r_leave |-> !ready_q[r_tag_q]);
  assert_park_of_pending_command :
  assert property (@(posedge clk_i) park |-> p_pend && !ready_q[p_tag_q]);
  assert_exit_of_pending_command :
  assert property (@(posedge clk_i) lv_valid_q |-> pend_q[lv_tag_q]);
  assert_held_has_pending_predecessor :
  assert property (@(posedge clk_i)
    (lv_valid_q && lv_held) |-> pend_q[lv_pred] && succ_v_q[lv_pred] && (succ_q[lv_pred] == lv_tag_q));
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
