// idn_fe_tagtab: the tag table. Static fields of each tag (scatter list, address, mask, t,
// user metadata, ring, descriptor index) sit in an idn_ram_2p written at acceptance, the
// progress in a second, updated by a read-modify-write: stage 0 takes one event per cycle
// from the source queues (control unit first, then round-robin) and reads the RAMs by tag;
// stage 1 decodes them (SECDED) and presents event, static fields and progress to
// idn_fe_flow. Two more RAMs hold second copies, of the progress and of the completion
// fields (the low CPL_W static bits): where one copy is uncorrectable the other is used and
// rewritten. An uncorrectable static word sets the tag's command-memory error bit and
// upd_ecc_o (reported once per command). A progress, or a ring and index, uncorrectable in
// both copies is lost (upd_lost_o): the command completes, its tag is held busy until
// reset and its later events are dropped. Corrected words are counted on fix_cnt_o. The
// result is written to both progress copies from the write-back register a cycle later;
// stage 1 forwards the two write-backs its RAM reads missed. Busy, abort, abort-pending,
// AXI-error, command-memory error and hold bits per tag are flops, set and cleared by
// index, never searched. The program issue unit reads a parked program's static fields
// through a read slot (no event taken in a cycle with st_rd_req_i). An event is taken only
// when room_i for its kind says its action queues have space.
// Latency: two cycles from a source queue to stage 1; the RAM is written a cycle later.
// Throughput: one event per cycle. Handshakes: valid/ready per source; the stage-1
// write-back has no handshake.
module idn_fe_tagtab #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type fe_evt_t    = logic,
    parameter type fe_static_t = logic,
    parameter type fe_prog_t   = logic,
    // The low CPL_W bits of fe_static_t: the fields a completion carries (second copy)
    parameter int unsigned CPL_W = 1,
    localparam int unsigned NSRC  = idn_fe_pkg::NUM_SRC,
    localparam int unsigned TAG_W = idn_cfg_pkg::tag_bits(CFG)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Event sources
    input  logic       [                     NSRC-1:0] src_valid_i,
    output logic       [                     NSRC-1:0] src_ready_o,
    input  fe_evt_t                                    src_evt_i         [NSRC],
    // Space behind the update stage
    input  logic       [idn_fe_pkg::NUM_EVT_KINDS-1:0] room_i,
    // Acceptance of a command (static write, busy set, stop bits cleared)
    input  logic                                       accept_i,
    input  logic       [                    TAG_W-1:0] accept_tag_i,
    input  fe_static_t                                 accept_static_i,
    // Static-field read slot of the program issue unit (data in upd_static_o next cycle)
    input  logic                                       st_rd_req_i = 1'b0,
    input  logic       [                    TAG_W-1:0] st_rd_tag_i = '0,
    // Abort by tag from the register file; a held abort applied by the control unit to
    // the descriptor of accept_tag_i (completed aborted instead of accepted)
    input  logic                                       abort_i,
    input  logic       [                    TAG_W-1:0] abort_tag_i,
    input  logic                                       abort_apply_i,
    // Uncorrectable scheduler-command payload of a tag (idn_fe_schedq)
    input  logic                                       ecc_set_i = 1'b0,
    input  logic       [                    TAG_W-1:0] ecc_set_tag_i = '0,
    // Update stage (stage 1)
    output logic                                       upd_valid_o,
    output fe_evt_t                                    upd_evt_o,
    output fe_static_t                                 upd_static_o,
    output fe_prog_t                                   upd_prog_o,
    output logic                                       upd_busy_o,
    output logic                                       upd_abort_o,
    output logic                                       upd_ecc_o,
    // Record lost: progress, or ring and index, uncorrectable in both copies
    output logic                                       upd_lost_o,
    input  fe_prog_t                                   upd_prog_i,
    input  logic                                       upd_release_i,
    input  logic                                       upd_axi_err_i,
    // Tag state vectors
    output logic       [             CFG.num_tags-1:0] busy_o,
    output logic       [             CFG.num_tags-1:0] stop_o,
    output logic       [             CFG.num_tags-1:0] abort_pend_o,
    output logic       [             CFG.num_tags-1:0] ecc_stop_o,
    output logic                                       abort_miss_o,
    // Command-memory check: the read slot's static word uncorrectable (with upd_static_o),
    // corrected words of this cycle, an uncorrectable word of this cycle
    output logic                                       st_rd_err_o,
    output logic       [                          2:0] fix_cnt_o,
    output logic                                       ecc_err_o
);

  import idn_fe_pkg::*;

  localparam int unsigned NT = CFG.num_tags;
  localparam int unsigned NRSP = NSRC - 1;  // sources after the control unit
  // SECDED data words: the structs, widened to the code's four-bit minimum if smaller.
  localparam int unsigned ST_W = $bits(fe_static_t);
  localparam int unsigned PR_W = $bits(fe_prog_t);
  localparam int unsigned ST_DW = (ST_W < 4) ? 4 : ST_W;
  localparam int unsigned PR_DW = (PR_W < 4) ? 4 : PR_W;
  localparam int unsigned ST_CHK = idn_secded_pkg::check_bits(ST_DW);
  localparam int unsigned PR_CHK = idn_secded_pkg::check_bits(PR_DW);
  localparam int unsigned CC_DW = (CPL_W < 4) ? 4 : CPL_W;
  localparam int unsigned CC_CHK = idn_secded_pkg::check_bits(CC_DW);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_tagtab: invalid configuration");
  end
  if (SRC_CTRL != 0) begin : gen_src_check
    $error("idn_fe_tagtab: the control unit must be event source 0");
  end
  if ($bits(fe_evt_t) <= 1) begin : gen_evt_check
    $error("idn_fe_tagtab: fe_evt_t not overridden");
  end
  if ($bits(fe_static_t) <= 1) begin : gen_static_check
    $error("idn_fe_tagtab: fe_static_t not overridden");
  end
  if ($bits(fe_prog_t) <= 1) begin : gen_prog_check
    $error("idn_fe_tagtab: fe_prog_t not overridden");
  end
  if ((CPL_W < 1) || (CPL_W > ST_W)) begin : gen_cpl_check
    $error("idn_fe_tagtab: the completion fields must be part of the static word");
  end

  logic     [                         NSRC-1:0] q_valid;
  logic     [                         NSRC-1:0] q_ready;
  fe_evt_t                                      q_evt          [NSRC];
  fe_evt_t                                      arb_evt;
  logic                                         take;
  logic     [                         NRSP-1:0] rsp_valid;
  logic     [                         NRSP-1:0] rsp_ready;
  fe_evt_t                                      rsp_evt        [NRSP];
  logic                                         rsp_arb_valid;
  logic                                         rsp_arb_ready;
  fe_evt_t                                      rsp_arb_evt;
  logic                                         ctrl_go;
  logic                                         rsp_pass;
  logic     [idn_cfg_pkg::clog2_min1(NRSP)-1:0] arb_idx;
  logic                                         slot_free;

  logic                                         s1_valid_q;
  fe_evt_t                                      s1_evt_q;
  fe_prog_t                                     prog_rd;
  logic                                         wb_valid_q;
  logic     [                        TAG_W-1:0] wb_tag_q;
  fe_prog_t                                     wb_prog_q;
  logic                                         wb2_valid_q;
  logic     [                        TAG_W-1:0] wb2_tag_q;
  fe_prog_t                                     wb2_prog_q;

  // Stored words and their decode
  logic     [                        ST_DW-1:0] st_wr_data;
  logic                                         st_scrub;
  logic                                         acc_q;
  logic     [                        TAG_W-1:0] acc_tag_q;
  logic     [                        TAG_W-1:0] st_scrub_tag;
  logic     [                       ST_CHK-1:0] st_wr_chk;
  logic     [                 ST_CHK+ST_DW-1:0] st_rd_word;
  logic     [                        ST_DW-1:0] st_rd_data;
  logic                                         st_corr;
  logic                                         st_err;
  logic     [                        PR_DW-1:0] pr_wr_data;
  logic     [                       PR_CHK-1:0] pr_wr_chk;
  logic     [                 PR_CHK+PR_DW-1:0] pr_rd_word;
  logic     [                        PR_DW-1:0] pr_rd_data;
  logic                                         pr_corr;
  logic                                         pr_err;
  // Second copies: completion fields (cc_) and progress (pc_)
  logic     [                        ST_DW-1:0] st_out;
  logic     [                        CC_DW-1:0] cc_wr_data;
  logic     [                       CC_CHK-1:0] cc_wr_chk;
  logic     [                 CC_CHK+CC_DW-1:0] cc_rd_word;
  logic     [                        CC_DW-1:0] cc_rd_data;
  logic                                         cc_corr;
  logic                                         cc_err;
  logic                                         cc_scrub;
  logic     [                 PR_CHK+PR_DW-1:0] pc_rd_word;
  logic     [                        PR_DW-1:0] pc_rd_data;
  logic                                         pc_corr;
  logic                                         pc_err;
  logic                                         st_fix;
  logic                                         cc_fix;
  logic                                         pr_fix;
  logic                                         pc_fix;
  logic                                         pr_lost;
  logic                                         st_lost;
  logic                                         rec_lost;
  logic                                         s1_ecc_new;
  logic                                         slot_ecc_new;
  logic     [                           NT-1:0] hold_q;
  logic                                         fwd_wb;
  logic                                         fwd_wb2;
  logic                                         live;
  logic                                         st_used;
  logic                                         pr_used;
  logic                                         st_rd_q;
  logic     [                        TAG_W-1:0] st_rd_tag_q;
  logic                                         s1_ecc_set;
  logic                                         slot_ecc_set;
  logic     [                           NT-1:0] ecc_q;

  logic     [                           NT-1:0] busy_q;
  logic     [                           NT-1:0] abort_q;
  logic     [                           NT-1:0] pend_q;
  logic     [                           NT-1:0] axi_err_q;
  logic                                         abort_accepted;
  logic                                         abort_hold;

  // ---------------------------------------------------------------------------------------
  // Source queues and the event arbiter (stage 0)
  // ---------------------------------------------------------------------------------------
  for (genvar s = 0; s < NSRC; s++) begin : gen_src
    idn_stream_reg #(
        .T(fe_evt_t)
    ) u_src_q (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (src_valid_i[s]),
        .in_ready_o (src_ready_o[s]),
        .in_data_i  (src_evt_i[s]),
        .out_valid_o(q_valid[s]),
        .out_ready_i(q_ready[s]),
        .out_data_o (q_evt[s])
    );
  end

  // The control unit's events (EVT_INIT, EVT_ISSUED) have priority: the control unit
  // starts a program's data jobs only after its EVT_INIT has entered its queue, so no
  // H2B response of the command can reach stage 0 before the command's EVT_INIT (the
  // other responses of a command follow events of the command itself).
  // A response competes only while it can be taken: the arbiter holds a grant while its
  // request stays high, and a held H2B response without encode-queue room would otherwise
  // block the codec responses that free the codec for the encode jobs it waits for.
  for (genvar s = 0; s < NRSP; s++) begin : gen_rsp_src
    assign rsp_valid[s] = q_valid[s+1] && room_i[q_evt[s+1].kind] &&
                          (!q_valid[SRC_CTRL] ||
                           (!room_i[q_evt[SRC_CTRL].kind] && (q_evt[s+1].kind != EVT_H2B)));
    assign rsp_evt[s] = q_evt[s+1];
    assign q_ready[s+1] = rsp_ready[s];
  end

  idn_stream_arb #(
      .T(fe_evt_t),
      .N(NRSP)
  ) u_evt_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_valid),
      .in_ready_o (rsp_ready),
      .in_data_i  (rsp_evt),
      .out_valid_o(rsp_arb_valid),
      .out_ready_i(rsp_arb_ready),
      .out_data_o (rsp_arb_evt),
      .out_idx_o  (arb_idx)
  );

  // A control event without room (its scheduler commands wait for a full die queue) lets
  // the responses pass, except host-to-buffer responses, which may belong to a program
  // whose EVT_INIT is that waiting event. The responses complete the dispatched commands
  // that free the die queues.
  // The static read slot of the program issue unit takes the RAM's read port for a cycle.
  assign slot_free = !st_rd_req_i;
  assign ctrl_go = slot_free && q_valid[SRC_CTRL] && room_i[q_evt[SRC_CTRL].kind];
  assign rsp_pass          = !q_valid[SRC_CTRL] ||
                             (!room_i[q_evt[SRC_CTRL].kind] && (rsp_arb_evt.kind != EVT_H2B));
  assign q_ready[SRC_CTRL] = slot_free && room_i[q_evt[SRC_CTRL].kind];
  assign rsp_arb_ready = slot_free && room_i[rsp_arb_evt.kind] && rsp_pass;
  assign arb_evt = (ctrl_go || !rsp_arb_valid) ? q_evt[SRC_CTRL] : rsp_arb_evt;
  assign take = ctrl_go || (rsp_arb_valid && rsp_arb_ready);

  // ---------------------------------------------------------------------------------------
  // RAMs: static fields (written at acceptance) and progress (read-modify-write)
  // ---------------------------------------------------------------------------------------
  // Written at acceptance; a corrected static word is written back (scrubbed) in a cycle
  // without an acceptance, so a stored single-bit error is counted once and cannot grow
  // into a double one. A scrub that meets an acceptance is skipped (the next read corrects
  // and scrubs again).
  // The word read must still be the tag's: not rewritten by an acceptance in the read's
  // cycle (the RAM then returned the old word).
  assign st_scrub = st_used && st_corr && !st_err && !accept_i &&
                    !(acc_q && (acc_tag_q == st_scrub_tag));
  assign st_scrub_tag = st_rd_q ? st_rd_tag_q : s1_evt_q.tag;
  assign st_wr_data = accept_i ? ST_DW'(accept_static_i) : st_rd_data;

  idn_secded_enc #(
      .DATA_BITS(ST_DW)
  ) u_static_enc (
      .data_i (st_wr_data),
      .check_o(st_wr_chk)
  );

  idn_ram_2p #(
      .DEPTH(NT),
      .WIDTH(ST_CHK + ST_DW)
  ) u_static_ram (
      .clk_i    (clk_i),
      .wr_en_i  (accept_i || st_scrub),
      .wr_addr_i(accept_i ? accept_tag_i : st_scrub_tag),
      .wr_data_i({st_wr_chk, st_wr_data}),
      .rd_en_i  (take || st_rd_req_i),
      .rd_addr_i(st_rd_req_i ? st_rd_tag_i : arb_evt.tag),
      .rd_data_o(st_rd_word)
  );

  idn_secded_dec #(
      .DATA_BITS(ST_DW)
  ) u_static_dec (
      .data_i (st_rd_word[ST_DW-1:0]),
      .check_i(st_rd_word[ST_CHK+ST_DW-1:ST_DW]),
      .data_o (st_rd_data),
      .corr_o (st_corr),
      .err_o  (st_err)
  );

  // Second copy of the completion fields, written with the static word at acceptance. A
  // copy found corrected, or uncorrectable while the static word is not, is rewritten (from
  // the static word where that one is trusted), with the static word's scrub rules. Where
  // the static word is uncorrectable its completion fields come from this copy; the rest
  // of that word cannot be restored (the command ends ST_CTRL_ECC), so it is not rewritten.
  assign cc_scrub = st_used && (cc_corr || (cc_err && !st_err)) && !accept_i &&
                    !(acc_q && (acc_tag_q == st_scrub_tag));
  assign cc_wr_data = accept_i ? CC_DW'(ST_DW'(accept_static_i) & ST_DW'((1 << CPL_W) - 1)) :
                      (st_err ? cc_rd_data : CC_DW'(st_rd_data[CPL_W-1:0]));

  idn_secded_enc #(
      .DATA_BITS(CC_DW)
  ) u_cpl_copy_enc (
      .data_i (cc_wr_data),
      .check_o(cc_wr_chk)
  );

  idn_ram_2p #(
      .DEPTH(NT),
      .WIDTH(CC_CHK + CC_DW)
  ) u_cpl_copy_ram (
      .clk_i    (clk_i),
      .wr_en_i  (accept_i || cc_scrub),
      .wr_addr_i(accept_i ? accept_tag_i : st_scrub_tag),
      .wr_data_i({cc_wr_chk, cc_wr_data}),
      .rd_en_i  (take || st_rd_req_i),
      .rd_addr_i(st_rd_req_i ? st_rd_tag_i : arb_evt.tag),
      .rd_data_o(cc_rd_word)
  );

  idn_secded_dec #(
      .DATA_BITS(CC_DW)
  ) u_cpl_copy_dec (
      .data_i (cc_rd_word[CC_DW-1:0]),
      .check_i(cc_rd_word[CC_CHK+CC_DW-1:CC_DW]),
      .data_o (cc_rd_data),
      .corr_o (cc_corr),
      .err_o  (cc_err)
  );

  // Only the completion fields pass through the copy select; the fields the flow's actions
  // use come straight from the decoder.
  // Both uncorrectable: no trusted ring and index exist, and the completion carries zeros
  // there (the command is lost, rec_lost).
  always_comb begin : proc_static_out
    st_out = st_rd_data;
    if (st_err) begin
      st_out[CPL_W-1:0] = cc_err ? '0 : cc_rd_data[CPL_W-1:0];
    end
  end

  assign upd_static_o = fe_static_t'(st_out[ST_W-1:0]);

  // The progress RAM is written from the write-back register.
  assign pr_wr_data   = PR_DW'(wb_prog_q);

  idn_secded_enc #(
      .DATA_BITS(PR_DW)
  ) u_prog_enc (
      .data_i (pr_wr_data),
      .check_o(pr_wr_chk)
  );

  idn_ram_2p #(
      .DEPTH(NT),
      .WIDTH(PR_CHK + PR_DW)
  ) u_prog_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wb_valid_q),
      .wr_addr_i(wb_tag_q),
      .wr_data_i({pr_wr_chk, pr_wr_data}),
      .rd_en_i  (take),
      .rd_addr_i(arb_evt.tag),
      .rd_data_o(pr_rd_word)
  );

  idn_secded_dec #(
      .DATA_BITS(PR_DW)
  ) u_prog_dec (
      .data_i (pr_rd_word[PR_DW-1:0]),
      .check_i(pr_rd_word[PR_CHK+PR_DW-1:PR_DW]),
      .data_o (pr_rd_data),
      .corr_o (pr_corr),
      .err_o  (pr_err)
  );

  // Second copy of the progress: written with the first from the write-back register (the
  // same word and check bits), read with it; a copy that is uncorrectable gives way to the
  // other, and the event's write-back rewrites both.
  idn_ram_2p #(
      .DEPTH(NT),
      .WIDTH(PR_CHK + PR_DW)
  ) u_prog_copy_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wb_valid_q),
      .wr_addr_i(wb_tag_q),
      .wr_data_i({pr_wr_chk, pr_wr_data}),
      .rd_en_i  (take),
      .rd_addr_i(arb_evt.tag),
      .rd_data_o(pc_rd_word)
  );

  idn_secded_dec #(
      .DATA_BITS(PR_DW)
  ) u_prog_copy_dec (
      .data_i (pc_rd_word[PR_DW-1:0]),
      .check_i(pc_rd_word[PR_CHK+PR_DW-1:PR_DW]),
      .data_o (pc_rd_data),
      .corr_o (pc_corr),
      .err_o  (pc_err)
  );

  assign prog_rd = fe_prog_t'(pr_err ? pc_rd_data[PR_W-1:0] : pr_rd_data[PR_W-1:0]);

  // Padding bits of words narrower than the code's minimum (never set).
  logic unused_pad;
  assign unused_pad = ^{st_out, pr_rd_data, pc_rd_data, cc_rd_data};

  // ---------------------------------------------------------------------------------------
  // Stage 1 and forwarding. The progress of a stage-1 event is written to the RAM from the
  // write-back register in the next cycle, so the RAM read of the event in stage 1 missed
  // the results of its two predecessors in stage 1: the one just before is in the
  // write-back register, the one before that in the second write-back register (being
  // written to the RAM in this cycle). The later one wins.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      wb_valid_q  <= 1'b0;
      wb2_valid_q <= 1'b0;
    end else begin
      s1_valid_q  <= take;
      wb_valid_q  <= s1_valid_q;
      wb2_valid_q <= wb_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s1_evt_q <= arb_evt;
    end
    if (s1_valid_q) begin
      wb_tag_q  <= s1_evt_q.tag;
      wb_prog_q <= upd_prog_i;
    end
    if (wb_valid_q) begin
      wb2_tag_q  <= wb_tag_q;
      wb2_prog_q <= wb_prog_q;
    end
  end

  assign fwd_wb      = wb_valid_q && (wb_tag_q == s1_evt_q.tag);
  assign fwd_wb2     = wb2_valid_q && (wb2_tag_q == s1_evt_q.tag);

  assign upd_valid_o = s1_valid_q;
  assign upd_evt_o   = s1_evt_q;
  assign upd_prog_o  = fwd_wb ? wb_prog_q : (fwd_wb2 ? wb2_prog_q : prog_rd);
  // A held tag is not in flight for the flow: its events are dropped.
  assign upd_busy_o  = busy_q[s1_evt_q.tag] && !hold_q[s1_evt_q.tag];
  assign upd_abort_o = abort_q[s1_evt_q.tag];

  // ---------------------------------------------------------------------------------------
  // Command-memory check. A word counts only where it is used: the static word of an event
  // of a tag in flight (its EVT_INIT included: the tag is busy from its acceptance, two
  // cycles before), the progress word of such an event unless it was forwarded (EVT_INIT
  // does not read it), the static word of the read slot one cycle after its request.
  // Words of tags not in flight may never have been written; those of a held tag are no
  // longer checked (its record is lost).
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_rd_q <= 1'b0;
    end else begin
      st_rd_q <= st_rd_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_rd_req_i) begin
      st_rd_tag_q <= st_rd_tag_i;
    end
    if (accept_i) begin
      acc_tag_q <= accept_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= 1'b0;
    end else begin
      acc_q <= accept_i;
    end
  end

  assign live           = s1_valid_q && busy_q[s1_evt_q.tag] && !hold_q[s1_evt_q.tag];
  assign st_used        = live || st_rd_q;
  assign pr_used        = live && (s1_evt_q.kind != EVT_INIT) && !fwd_wb && !fwd_wb2;
  // A progress uncorrectable in both copies cannot be trusted, nor a ring and index
  // uncorrectable in both the static word and its copy: the command ends at once and its
  // tag is held. Not at EVT_INIT, which may push no completion (the error bit stops the
  // command, and its next event finds the static word lost again: it is not rewritten).
  assign pr_lost        = pr_used && pr_err && pc_err;
  assign st_lost        = live && (s1_evt_q.kind != EVT_INIT) && st_err && cc_err;
  assign rec_lost       = pr_lost || st_lost;
  assign s1_ecc_set     = live && (st_err || pr_lost);
  assign slot_ecc_set   = st_rd_q && st_err;
  // An uncorrectable word is reported once per command: the static word is not rewritten
  // (its data is lost), so later events of the command read it uncorrectable again.
  assign s1_ecc_new     = s1_ecc_set && !ecc_q[s1_evt_q.tag];
  assign slot_ecc_new   = slot_ecc_set && !ecc_q[st_rd_tag_q];

  // Words corrected, or replaced by their other copy, in this cycle.
  assign st_fix         = st_used && st_corr;
  assign cc_fix         = st_used && (cc_corr || (cc_err && !st_err));
  assign pr_fix         = pr_used && (pr_corr || (pr_err && !pc_err));
  assign pc_fix         = pr_used && (pc_corr || (pc_err && !pr_err));

  assign upd_ecc_o      = ecc_q[s1_evt_q.tag] || s1_ecc_set;
  assign upd_lost_o     = rec_lost;
  assign st_rd_err_o    = slot_ecc_set;
  assign fix_cnt_o      = 3'(st_fix) + 3'(cc_fix) + 3'(pr_fix) + 3'(pc_fix);
  assign ecc_err_o      = s1_ecc_new || slot_ecc_new;

  // ---------------------------------------------------------------------------------------
  // Tag state bits. Acceptance sets busy and the stop bits of the new command: clear, or
  // the abort bit set by an abort of that tag in the same cycle. An abort of a tag in
  // flight sets its abort bit. An abort of a tag neither in flight nor being accepted is
  // held as pending for that tag: the control unit completes the tag's next valid
  // descriptor as aborted (abort_apply_i, which clears the bit) instead of accepting it,
  // and a pending bit blocks acceptance, so a held abort and a command in flight never
  // share a tag. An abort of a tag whose abort is already pending is answered by
  // abort_miss_o and dropped. Release clears busy, except for a lost record: that tag is
  // held busy until reset (hold_q), so no response still on its way can reach a later
  // command of the tag, and no descriptor is accepted on it (ST_TAG_BUSY).
  // ---------------------------------------------------------------------------------------
  assign abort_accepted = abort_i && accept_i && (abort_tag_i == accept_tag_i);
  assign abort_hold     = abort_i && !busy_q[abort_tag_i] && !abort_accepted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      abort_q   <= '0;
      pend_q    <= '0;
      axi_err_q <= '0;
      ecc_q     <= '0;
      hold_q    <= '0;
    end else begin
      for (int unsigned i = 0; i < NT; i++) begin
        if (accept_i && (accept_tag_i == TAG_W'(i))) begin
          busy_q[i] <= 1'b1;
        end else if (upd_valid_o && upd_release_i && !rec_lost && (s1_evt_q.tag == TAG_W'(i))) begin
          busy_q[i] <= 1'b0;
        end
        if (rec_lost && (s1_evt_q.tag == TAG_W'(i))) begin
          hold_q[i] <= 1'b1;
        end
        if (accept_i && (accept_tag_i == TAG_W'(i))) begin
          abort_q[i] <= abort_accepted;
        end else if (abort_i && (abort_tag_i == TAG_W'(i)) && busy_q[i]) begin
          abort_q[i] <= 1'b1;
        end
        if (abort_apply_i && (accept_tag_i == TAG_W'(i))) begin
          pend_q[i] <= 1'b0;
        end else if (abort_hold && (abort_tag_i == TAG_W'(i))) begin
          pend_q[i] <= 1'b1;
        end
        if (upd_valid_o && upd_axi_err_i && (s1_evt_q.tag == TAG_W'(i))) begin
          axi_err_q[i] <= 1'b1;
        end else if (accept_i && (accept_tag_i == TAG_W'(i))) begin
          axi_err_q[i] <= 1'b0;
        end
        // Set by an uncorrectable word of the tag's current command: its stage-1 event,
        // its read slot, its scheduler-command payload; cleared at acceptance.
        if ((s1_ecc_set && (s1_evt_q.tag == TAG_W'(i))) ||
            (slot_ecc_set && (st_rd_tag_q == TAG_W'(i))) ||
            (ecc_set_i && (ecc_set_tag_i == TAG_W'(i)))) begin
          ecc_q[i] <= 1'b1;
        end else if (accept_i && (accept_tag_i == TAG_W'(i))) begin
          ecc_q[i] <= 1'b0;
        end
      end
    end
  end

  assign busy_o       = busy_q;
  assign stop_o       = abort_q | axi_err_q;
  assign ecc_stop_o   = ecc_q;
  assign abort_pend_o = pend_q;
  assign abort_miss_o = abort_hold && pend_q[abort_tag_i];

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_no_event_in_static_read_slot :
  assert property (@(posedge clk_i) st_rd_req_i |-> !take);
  assert_static_read_of_busy_tag :
  assert property (@(posedge clk_i) st_rd_req_i |-> busy_q[st_rd_tag_i]);
  assert_event_from_valid_source :
  assert property (@(posedge clk_i) rsp_arb_valid |-> rsp_valid[arb_idx]);
  assert_accept_only_free_tag :
  assert property (@(posedge clk_i) accept_i |-> !busy_q[accept_tag_i]);
  assert_release_only_busy_tag :
  assert property (@(posedge clk_i) (upd_valid_o && upd_release_i) |-> busy_q[s1_evt_q.tag]);
  assert_pending_never_in_flight :
  assert property (@(posedge clk_i) ((pend_q & busy_q) == '0));
  assert_accept_only_without_pending_abort :
  assert property (@(posedge clk_i) accept_i |-> !pend_q[accept_tag_i]);
  assert_apply_only_pending_abort :
  assert property (@(posedge clk_i) abort_apply_i |-> (pend_q[accept_tag_i] && !accept_i));
  assert_ecc_set_of_busy_tag :
  assert property (@(posedge clk_i) ecc_set_i |-> busy_q[ecc_set_tag_i]);
  assert_scrub_of_busy_tag :
  assert property (@(posedge clk_i) st_scrub |-> busy_q[st_scrub_tag]);
  assert_copy_scrub_of_busy_tag :
  assert property (@(posedge clk_i) cc_scrub |-> busy_q[st_scrub_tag]);
  // The static word of a tag and its copy of the completion fields are written together.
  assert_copy_written_with_static_word :
  assert property (@(posedge clk_i) accept_i |-> u_cpl_copy_ram.wr_en_i);
  assert_lost_progress_is_used :
  assert property (@(posedge clk_i) upd_lost_o |-> (live && upd_ecc_o));
  assert_slot_read_not_beside_event :
  assert property (@(posedge clk_i) st_rd_q |-> !s1_valid_q);
  assert_held_tag_stays_busy :
  assert property (@(posedge clk_i) ((hold_q & ~busy_q) == '0));
  assert_held_tag_stopped :
  assert property (@(posedge clk_i) ((hold_q & ~ecc_q) == '0));
  assert_no_release_and_accept_same_tag :
  assert property (@(posedge clk_i)
    (upd_valid_o && upd_release_i && accept_i) |-> (accept_tag_i != s1_evt_q.tag));
`endif

endmodule
