// idn_seq_die_flow: operation flow of one die context. Decides, per die, what its
// operation does next: the flow state (start, command job, busy wait, frames, data out,
// sector reports, frame release, completions, per-plane status, suspend, the cache
// sequence wait, the end of a dropped program, the wait for a channel reset), which
// operation the jobs run for (the main op, a preempting read, a cache predecessor), the
// events that end a busy wait (ready, time-out, suspend), and how a channel flush ends the
// job in progress (cut). The bus jobs and the busy purposes are idn_seq_die_jobs', the cache
// sequence decisions idn_seq_die_chain's (both inside).
// A busy wait past its time-out resets this die alone (FFh, or RESET LUN with reset_lun;
// t_rst, ready poll) and ends its operation NST_TIMEOUT. A channel reset (PEV_TIMEOUT)
// reaches every die once (chan_flush_i); the operation in progress ends at its next point
// off the bus (NST_TIMEOUT for a die whose own time-out came first, else NST_FLUSHED) and
// the die gets FFh; an operation past its array phase finishes first. A recovery reset
// that ends ready is followed by the retry default feature write (retry_feat_valid); one
// that does not, or a time-out of that write, takes the die offline: its operations end
// NST_OFFLINE without a bus cycle until online_i resets it and it becomes ready.
// Latency: the state and its decisions change the cycle after their event; the job request
// to the phase engine is combinational from the event.
// Handshakes: none of its own: one-cycle events to and from the context's units.
module idn_seq_die_flow #(
    parameter idn_cfg_pkg::idn_cfg_t CFG       = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   nand_op_t = logic
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t       regs_i,
    // Slots: the operations and the completions pending
    input  nand_op_t                     main_op_i,
    input  logic                         main_valid_i,
    input  nand_op_t                     next_op_i,
    input  logic                         next_valid_i,
    input  nand_op_t                     prior_op_i,
    input  logic                         prior_valid_i,
    input  idn_enc_pkg::nand_op_e        cur_kind_i,          // kind of the op of the jobs
    input  logic                         use_retry_i,         // ... with retry features
    input  logic                   [5:0] done_pend_i,
    input  logic                   [5:0] done_sel_i,
    input  logic                         done_fire_i,
    // Busy wait (idn_seq_die_poll)
    input  logic                         poll_ready_i,
    input  logic                         poll_timeout_i,
    input  logic                         poll_can_leave_i,
    input  logic                         poll_can_abandon_i,
    input  logic                         poll_ardy_i,         // status of the ready: SR_ARDY
    output logic                         poll_start_o,
    output logic                         poll_load_o,
    output idn_seq_pkg::busy_e           poll_bp_o,
    output logic                         poll_need_sr_o,
    output logic                         poll_leave_o,        // the suspend starts
    output logic                         poll_flush_o,        // a channel reset ends the wait
    // Phase engine
    input  logic                         ph_done_i,
    input  logic                         ph_idle_i,
    output logic                         ph_start_o,
    output idn_seq_pkg::seq_job_e        ph_job_o,
    output idn_enc_pkg::opc_idx_e        ph_sc_idx_o,
    output logic                         ph_cache_o,
    output logic                         ft_default_o,
    // Frames
    input  logic                         alloc_done_i,
    input  logic                         rd_all_i,
    input  logic                         free_pend_i,
    output logic                         pg_start_o,          // a program's first job starts
    output logic                   [1:0] rd_src_o,            // whose data out holds the frames
    // Suspend (idn_seq_die_susp) and the confirm hold (idn_seq_die_din)
    input  logic                         suspend_now_i,
    input  logic                         susp_done_i,
    input  logic                         susp_suspended_i,
    input  logic                         susp_rdy_i,          // the byte after the suspend:
                                                              // ready, the operation ended
    input  logic                         din_drop_i,
    input  logic                         pst_again_i,         // read the planes' status again
    output logic                         pe_wait_o,           // the program or erase waits busy
    output logic                         susp_ended_o,        // the suspend found it ended
    output logic                         susp_late_o,         // ... after the suspend's busy
    // State and the operation of the jobs
    output idn_seq_pkg::flow_e           state_o,
    output logic                         cur_pre_o,
    output logic                         cur_prior_o,
    // Events to the statuses and the slots
    output idn_seq_pkg::busy_e           bp_o,
    output logic                         ev_ready_o,
    output logic                         ev_rst_fail_o,       // a reset command timed out
    output logic                         ev_end_o,            // time-out or channel reset
    output logic                         ev_end_tmo_o,        // ... a time-out
    output logic                         ev_flush_chain_o,    // reset at the chain wait
    output logic                         ev_flush_resume_o,   // reset instead of a resume
    output logic                         ev_buf_ecc_o,        // confirm dropped: buffer error
    output logic                         promote_o,           // a continuation starts
    output logic                         pg_late_o,           // confirm with 15h now
    output logic                         pg_wait_o,           // ... or wait for it
    input  logic                         prog_pend_i,         // program-pending hint
    output logic                         pg_cont_o,           // the main op continues a chain
    input  logic                         ph_cf_i,             // a program's confirm decided
    input  logic                         ph_cf_cache_i,       // ... 15h
    output logic                         do_end_o,            // a data out ended
    output logic                         free_end_o,          // program frames released
    output logic                         main_cont_o,         // the main program goes on
    output logic                         ev_release_o,        // the main operation ended
    output logic                         ev_resume_o,         // the resume starts
    output logic                         ev_pre_release_o,    // the preempting read ended
    output logic                         ev_prior_release_o,  // the predecessor ended
    output logic                         done_last_o,         // the last completion leaves
    // Channel reset: a bus fault on this die's op (the adapter's PEV_TIMEOUT) starts one
    // (pulse); a channel reset starts (pulse); the adapter timed out on this die's op
    output logic                         tmo_o,
    input  logic                         chan_flush_i,
    input  logic                         evt_timeout_i,
    // Offline die: reset it and bring it back (pulse); offline (level); an operation ends
    // at once because the die is offline (pulse); release that program's frames (pulse)
    input  logic                         online_i,
    output logic                         offline_o,
    output logic                         ev_offline_o,
    output logic                         off_rel_o
);

  import idn_enc_pkg::*;
  import idn_seq_pkg::*;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_flow: invalid configuration");
  end
  if ($bits(nand_op_t) <= 1) begin : gen_type_check
    $error("idn_seq_die_flow: nand_op_t must be overridden");
  end

  flow_e state_q;
  flow_e state_d;
  busy_e bp_q;
  logic cur_pre_q;  // the jobs run for the preempting read
  logic cur_pre_d;
  logic cur_prior_q;  // the data out runs for the predecessor
  logic cur_prior_d;
  logic main_cont_q;  // the main program continues after this busy wait (15h sent)
  logic main_cont_d;
  logic rst_req_q;  // a channel reset asks this die for FFh
  logic ft_default_q;  // feature write restores the default
  logic tmo_load_q;  // load the time-out when the busy wait starts
  logic timeout_q;  // a time-out or a channel reset ended the operation
  logic timeout_d;
  logic [1:0] rd_src_q;  // whose data out: 0 main, 1 preempting read, 2 prior op
  logic ph_start;
  seq_job_e ph_job;
  opc_idx_e ph_sc_idx;
  logic ph_cache;
  logic susp_taken;
  logic ev_susp_ended;  // the suspend found the program or erase ended (ready)
  logic ev_susp_back;  // neither: the busy wait goes on
  logic ev_susp_late;  // the status after the suspend's busy: the operation ended meanwhile
  logic rst_lun_q;  // the recovery reset after this die's time-out is RESET LUN
  logic rcv_feat_q;  // the default feature write after a recovery reset runs
  logic rcv_feat_go;  // ... starts
  logic rcv_feat_end;  // ... is over (ready or time-out)

  // ---------------------------------------------------------------------------------------
  // Cache sequences (idn_seq_die_chain).
  // ---------------------------------------------------------------------------------------
  logic rd_chain_head;  // the read at ready waits for its continuation
  logic pg_cache;  // the program at its start is confirmed with 15h
  logic rd_seq;  // the continuation is the next page of the predecessor's block(s)
  logic chain_promote;
  logic chain_end_rd;  // 3Fh for the read in the chain
  logic chain_end_plain;  // the head read's plain data out
  logic chain_end_pe;  // wait for the array after the last 15h
  logic ev_flush_chain;  // a channel reset ends the chain at its wait
  logic ev_flush_start;  // a channel reset before the continuation's first job
  logic main_chained;  // the main op is a continuation (started by a cache command)
  logic ecc_ardy_q;  // a dropped program waits for its predecessor's array first
  logic ecc_ffh_q;  // a dropped program's FFh is due
  logic ecc_ardy_go;
  logic ecc_ffh_go;

  idn_seq_die_chain #(
      .CFG      (CFG),
      .nand_op_t(nand_op_t)
  ) u_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .regs_i       (regs_i),
      .main_op_i    (main_op_i),
      .next_op_i    (next_op_i),
      .next_valid_i (next_valid_i),
      .prior_op_i   (prior_op_i),
      .wait_i       (state_q == ST_CHAIN),
      .wait_enter_i ((state_d == ST_CHAIN) && (state_q != ST_CHAIN)),
      .start_i      (state_q == ST_START),
      .head_i       ((state_q == ST_IDLE) && main_valid_i),
      .rst_req_i    (rst_req_q),
      .cur_pre_i    (cur_pre_q),
      .cur_kind_i   (cur_kind_i),
      .cur_retry_i  (use_retry_i),
      .prog_pend_i  (prog_pend_i),
      .rd_head_o    (rd_chain_head),
      .pg_cache_o   (pg_cache),
      .pg_late_o    (pg_late_o),
      .pg_wait_o    (pg_wait_o),
      .rd_seq_o     (rd_seq),
      .promote_o    (chain_promote),
      .end_rd_o     (chain_end_rd),
      .end_plain_o  (chain_end_plain),
      .end_pe_o     (chain_end_pe),
      .flush_chain_o(ev_flush_chain),
      .flush_start_o(ev_flush_start),
      .chained_o    (main_chained)
  );

  // ---------------------------------------------------------------------------------------
  // Events of the flow.
  // ---------------------------------------------------------------------------------------
  logic ev_timeout;  // the busy wait timed out
  logic ev_tmo_die;  // an operation timed out: this die is reset
  logic ev_ready;  // the die is ready
  logic done_fire;
  logic done_last;  // the last pending completion leaves
  logic done_last_prior;  // ... and it is the predecessor's: the main op goes on
  logic ev_prior_release;  // the predecessor's last completion leaves
  logic ev_resume;  // the preempting read is complete: resume the program or erase
  logic ev_release;  // the main operation is complete
  logic in_recovery;  // the recovery reset of this die is issued or awaited
  logic flush_ok;  // a channel reset may end the operation in progress
  logic ev_flush_phase;  // ... at the end of its command job
  logic ev_flush_busy;  // ... in its busy wait
  logic ev_flush_resume;  // ... instead of the resume after a preempting read
  logic rst_go;  // the recovery reset starts
  logic recover_end;  // the recovery reset is over (ready or time-out)
  logic ev_recover_again;  // a channel reset during the recovery wait: FFh again
  logic offline_q;  // the die's recovery reset failed: out of service
  logic online_pend_q;  // firmware asked for the die back: its reset is due when idle
  logic online_go;  // ... the die is idle: the reset is requested
  logic off_start;  // an operation to the offline die ends at once
  logic off_hold;  // offline and not in its own reset: a channel reset passes it by
  logic main_prog;  // the main op is a program (its frames are the sequencer's to release)

  assign ev_timeout = (state_q == ST_BUSY) && poll_timeout_i;
  // A reset command that does not become ready ends with NST_RST_FAIL; a recovery reset
  // that does not become ready ends the wait and takes the die offline. Any other time-out
  // resets this die alone: the channel's other dies go on (no channel reset).
  assign ev_tmo_die = ev_timeout && (bp_q != BP_RECOVER) && (bp_q != BP_RESET) && !rcv_feat_q;
  // A suspend that found the program or erase ended is its ready: the byte is its result.
  assign ev_ready = ((state_q == ST_BUSY) && poll_ready_i) || ev_susp_ended;
  assign done_fire = done_fire_i;
  assign done_last = (state_q == ST_DONE) && done_fire && ((done_pend_i & ~done_sel_i) == '0);
  assign done_last_prior = done_last && (done_sel_i[5:4] != '0);
  assign ev_prior_release = (state_q == ST_DONE) && done_fire && (done_sel_i[5:4] != '0) &&
                            ((done_pend_i[5:4] & ~done_sel_i[5:4]) == '0);
  assign ev_resume = done_last && !done_last_prior && !timeout_q && cur_pre_q && !rst_req_q;
  assign ev_flush_resume = done_last && !done_last_prior && !timeout_q && cur_pre_q && rst_req_q;
  assign ev_release = done_last && !done_last_prior && (timeout_q || !cur_pre_q);
  // The recovery FFh on the bus: a flush cuts it and it is sent again (cut_ffh). In its
  // wait the FFh may still be queued in the adapter, which a flush drops: the die gets
  // FFh again (a die that did reset takes a second FFh as well).
  assign in_recovery = (bp_q == BP_RECOVER) && (state_q == ST_PHASE);
  assign ev_recover_again = (state_q == ST_BUSY) && (bp_q == BP_RECOVER) && rst_req_q &&
                            poll_can_abandon_i && !poll_ready_i && !poll_timeout_i;
  // The default feature write after a complete read does not end the read.
  assign flush_ok        = rst_req_q && (bp_q != BP_RECOVER) && (bp_q != BP_RESET) &&
                           (bp_q != BP_BUF_ECC) &&
                           (bp_q != BP_PSTAT) && !((bp_q == BP_FEAT) && ft_default_q);
  assign ev_flush_phase = (state_q == ST_PHASE) && ph_done_i && flush_ok;
  assign ev_flush_busy   = (state_q == ST_BUSY) && flush_ok && poll_can_abandon_i &&
                           !poll_ready_i && !poll_timeout_i;
  assign rst_go          = (((state_q == ST_IDLE) || (state_q == ST_START) ||
                             (state_q == ST_RST_WAIT)) && rst_req_q) ||
                           ev_flush_busy || ev_flush_resume || ev_flush_chain || ev_recover_again;
  assign recover_end = (state_q == ST_BUSY) && (bp_q == BP_RECOVER) &&
                       (poll_ready_i || poll_timeout_i);
  // The default feature write follows a recovery reset that ended ready. It is part of the
  // recovery: its time-out starts no further reset, it takes the die offline.
  assign rcv_feat_go = recover_end && poll_ready_i && regs_i.retry_feat_valid;
  assign rcv_feat_end = (state_q == ST_BUSY) && rcv_feat_q && (poll_ready_i || poll_timeout_i);
  assign main_prog = (main_op_i.plane[0].op == NOP_PROGRAM);
  assign pg_start_o = ((state_q == ST_START) && (cur_kind_i == NOP_PROGRAM) && !rst_req_q) ||
                      (off_start && main_prog);
  // Only a fault of the bus itself resets the channel.
  assign tmo_o = evt_timeout_i;

  // ---------------------------------------------------------------------------------------
  // Offline die: set when a recovery reset (after a time-out, a channel reset or a request
  // to come back) is not ready within t_rst and timeout_misc; cleared when one is. While
  // offline every op ends at once (ST_OFFLINE: NST_OFFLINE, a program's frames released,
  // no bus cycle) and a channel reset sends no FFh; online_i, taken only while offline,
  // starts a reset from idle. An op waiting in the main slot meanwhile runs after it.
  // ---------------------------------------------------------------------------------------
  assign online_go = (state_q == ST_IDLE) && online_pend_q && offline_q && !rst_req_q;
  assign off_start = (state_q == ST_IDLE) && main_valid_i && offline_q && !rst_req_q && !online_go;
  assign off_hold  = offline_q &&
                     !(((state_q == ST_PHASE) || (state_q == ST_BUSY)) && (bp_q == BP_RECOVER));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offline_q <= 1'b0;
    end else if (recover_end) begin
      offline_q <= !poll_ready_i;
    end else if (rcv_feat_end) begin
      offline_q <= !poll_ready_i;
    end
  end

  // RESET LUN: only the recovery reset of a die whose own busy wait timed out; a channel
  // reset (which may cut it and send the reset again) and a request to bring the die back
  // use FFh.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_lun_q <= 1'b0;
    end else if (chan_flush_i || recover_end) begin
      rst_lun_q <= 1'b0;
    end else if (ev_tmo_die) begin
      rst_lun_q <= regs_i.reset_lun && regs_i.opcode_valid[OPC_RESET_LUN];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      online_pend_q <= 1'b0;
    end else if (online_go || rst_go) begin
      online_pend_q <= 1'b0;
    end else if (online_i && offline_q) begin
      online_pend_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Channel flush: the bus job in progress (or starting) when the flush begins is cut; the
  // adapter drops its ops. A cut FFh is sent again; a cut first job of an op or of a reset
  // op runs again after the reset; a cut default feature write after a complete read
  // leaves the read's completions as they are, as does a cut default feature write after
  // a recovery reset (the die gets FFh again); any other cut job ends its op.
  // ---------------------------------------------------------------------------------------
  logic  abort;
  logic  do_end_go;  // the read's sectors are all reported
  logic  cut;  // a bus job is cut
  logic  cut_ffh;
  logic  cut_first;
  logic  cut_keep;
  logic  cut_end;  // ... and its op ends
  logic  adp_tmo_q;  // the adapter timed out on this die's op
  flow_e cut_state;

  assign abort = chan_flush_i;
  assign do_end_go = (state_q == ST_DO_END) && rd_all_i;
  assign cut = abort && ((state_q == ST_PHASE) || (state_q == ST_DOUT) || (state_q == ST_SUSP) ||
                         ((state_q == ST_DO_END) && !rd_all_i) || ph_start);
  assign cut_ffh = cut && (rst_go || ((state_q == ST_PHASE) && (bp_q == BP_RECOVER)));
  assign cut_first = cut && !cut_ffh &&
                     ((state_q == ST_START) || ((state_q == ST_PHASE) && (bp_q == BP_RESET)));
  assign cut_keep = cut && !cut_ffh && !cut_first &&
                    (((state_q == ST_PHASE) && (bp_q == BP_FEAT) && ft_default_q) ||
                     (do_end_go && use_retry_i) || rcv_feat_go);
  assign cut_end = cut && !cut_ffh && !cut_first && !cut_keep;

  always_comb begin : cut_next_state
    if (cut_first) begin
      cut_state = ST_START;
    end else if (cut_ffh && (state_q == ST_IDLE)) begin
      cut_state = ST_IDLE;
    end else if (cut_ffh && (state_q == ST_START)) begin
      cut_state = ST_START;
    end else if (cut_ffh && (state_q == ST_PHASE) && (done_pend_i == '0)) begin
      cut_state = ST_IDLE;
    end else if (cut_keep && (done_pend_i == '0)) begin
      // The default feature write after a recovery reset without dones (a channel reset
      // of an idle die, a die brought back): the die gets its FFh from idle.
      cut_state = ST_IDLE;
    end else begin
      cut_state = ST_RST_WAIT;
    end
  end

  // The default feature write after a recovery reset: from its start to its ready or
  // time-out; a channel flush that cuts it ends it (the die gets FFh again).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcv_feat_q <= 1'b0;
    end else if (cut || rcv_feat_end) begin
      rcv_feat_q <= 1'b0;
    end else if (rcv_feat_go) begin
      rcv_feat_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adp_tmo_q <= 1'b0;
    end else if (evt_timeout_i) begin
      adp_tmo_q <= 1'b1;
    end else if (state_q == ST_IDLE) begin
      adp_tmo_q <= 1'b0;
    end
  end

  // The status byte after the suspend: not ready, the die suspends (the busy wait of the
  // suspend follows); ready, the program or erase had ended and the byte is its result.
  assign susp_taken = (state_q == ST_SUSP) && susp_done_i && susp_suspended_i;
  assign ev_susp_ended = (state_q == ST_SUSP) && susp_done_i && susp_rdy_i;
  assign ev_susp_back = (state_q == ST_SUSP) && susp_done_i && !susp_suspended_i && !susp_rdy_i;
  // The busy wait of a taken suspend ends ready: the status byte (polled, or read after R/B
  // high) decides. SR_ARDY low: the die holds the operation suspended and the read follows.
  // SR_ARDY high: the operation ended in the suspend latency; the byte carries its result
  // (SR_FAIL), no read runs under it and no resume is sent.
  assign ev_susp_late = (state_q == ST_BUSY) && poll_ready_i && (bp_q == BP_SUSPEND) && poll_ardy_i;

  assign poll_start_o  = ((state_q == ST_PHASE) && ph_done_i && !ev_flush_phase) ||
                       (state_q == ST_PSTAT) || chain_end_pe || susp_taken || ev_susp_back ||
                       ecc_ardy_go;
  // The busy wait of a suspend loads its time-out; a wait that goes on after a suspend
  // that was not taken continues the operation's count.
  assign poll_load_o = (tmo_load_q && !ev_susp_back) || chain_end_pe || susp_taken || ecc_ardy_go;
  assign poll_leave_o = (state_q == ST_BUSY) && suspend_now_i && poll_can_leave_i && !rst_req_q;

  // ---------------------------------------------------------------------------------------
  // Flow state.
  // ---------------------------------------------------------------------------------------
  always_comb begin : next_state
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (rst_req_q) begin
          state_d = ST_PHASE;
        end else if (off_start) begin
          state_d = ST_OFFLINE;
        end else if (main_valid_i && !online_go) begin
          state_d = ST_START;
        end
      end
      ST_OFFLINE:  state_d = main_prog ? ST_FREE_WAIT : ST_DONE;
      ST_START:    state_d = ST_PHASE;
      ST_PHASE: begin
        if (din_drop_i) begin
          state_d = ST_ECC;
        end else if (ph_done_i) begin
          state_d = ev_flush_phase ? ST_RST_WAIT : ST_BUSY;
        end
      end
      // A time-out wins over ready, ready over a channel reset, a channel reset over a
      // suspend.
      ST_BUSY: begin
        if (rcv_feat_go) begin
          state_d = ST_PHASE;
        end else if (recover_end || rcv_feat_end) begin
          state_d = (done_pend_i != '0) ? ST_DONE : ST_IDLE;
        end else if (ev_tmo_die) begin
          state_d = ST_RST_WAIT;
        end else if (ev_timeout) begin
          state_d = ST_DONE;
        end else if (ev_flush_busy || ev_recover_again) begin
          state_d = ST_PHASE;
        end else if (poll_leave_o) begin
          state_d = ST_SUSP;
        end else if (ev_ready) begin
          unique case (bp_q)
            BP_READ:     state_d = rd_chain_head ? ST_CHAIN : ST_ALLOC;
            BP_CACHE:    state_d = ST_ALLOC;
            BP_PE:       state_d = main_op_i.two_plane ? ST_PSTAT : ST_FREE_WAIT;
            BP_CEND:     state_d = main_op_i.two_plane ? ST_PSTAT : ST_FREE_WAIT;
            BP_CPROG:    state_d = (main_op_i.two_plane && prior_valid_i) ? ST_PSTAT : ST_FREE_WAIT;
            BP_PSTAT:    state_d = pst_again_i ? ST_PSTAT : (ecc_ffh_q ? ST_ECC : ST_FREE_WAIT);
            BP_BUF_ARDY: state_d = main_op_i.two_plane ? ST_PSTAT : ST_ECC;
            BP_BUF_ECC:  state_d = ST_FREE_WAIT;
            BP_FEAT:     state_d = ft_default_q ? ST_DONE : ST_PHASE;
            BP_SUSPEND: begin
              if (!ev_susp_late) begin
                state_d = ST_PHASE;
              end else begin
                state_d = main_op_i.two_plane ? ST_PSTAT : ST_FREE_WAIT;
              end
            end
            default:     state_d = ST_DONE;
          endcase
        end
      end
      ST_ALLOC:    if (alloc_done_i) state_d = ST_DOUT;
      ST_DOUT:     if (ph_done_i) state_d = ST_DO_END;
      ST_DO_END:   if (rd_all_i) state_d = use_retry_i ? ST_PHASE : ST_DONE;
      ST_FREE_WAIT: begin
        if (!free_pend_i) begin
          state_d = (main_cont_q && !prior_valid_i) ? ST_CHAIN : ST_DONE;
        end
      end
      ST_DONE: begin
        if (ev_release) begin
          state_d = ST_IDLE;
        end else if (ev_resume || ev_flush_resume) begin
          state_d = ST_PHASE;
        end else if (done_last_prior) begin
          state_d = ST_CHAIN;
        end
      end
      ST_RST_WAIT: if (rst_req_q) state_d = ST_PHASE;
      ST_PSTAT:    state_d = ST_BUSY;
      ST_ECC:      state_d = ecc_ardy_q ? ST_BUSY : ST_PHASE;
      ST_SUSP: begin
        if (ev_susp_ended) begin
          state_d = main_op_i.two_plane ? ST_PSTAT : ST_FREE_WAIT;
        end else if (susp_taken || ev_susp_back) begin
          state_d = ST_BUSY;
        end
      end
      ST_CHAIN: begin
        if (ev_flush_chain || chain_end_rd) begin
          state_d = ST_PHASE;
        end else if (chain_promote) begin
          state_d = ST_START;
        end else if (chain_end_plain) begin
          state_d = ST_ALLOC;
        end else if (chain_end_pe) begin
          state_d = ST_BUSY;
        end
      end
      default:     state_d = ST_IDLE;
    endcase
    if (cut) begin
      state_d = cut_state;
    end
  end

  // Which operation the jobs run for, and whether a time-out ended it.
  always_comb begin : operation_select
    cur_pre_d = cur_pre_q;
    timeout_d = timeout_q;
    if ((state_q == ST_IDLE) && main_valid_i) begin
      cur_pre_d = 1'b0;
      timeout_d = 1'b0;
    end else if (ev_timeout || ev_flush_phase || ev_flush_busy || ev_flush_resume ||
                 ev_flush_chain || ev_flush_start || cut_end) begin
      timeout_d = 1'b1;
    end else if (poll_leave_o) begin
      cur_pre_d = 1'b1;
    end else if (ev_susp_ended || ev_susp_back || ev_susp_late) begin
      cur_pre_d = 1'b0;
    end else if (done_last && !done_last_prior) begin
      cur_pre_d = 1'b0;
    end
  end

  // The data out after a 31h step is the predecessor's (from the cache register); the
  // main op's own data out follows its 3Fh or its successor's 31h.
  always_comb begin : chain_select
    cur_prior_d = cur_prior_q;
    main_cont_d = main_cont_q;
    if (ev_ready && (bp_q == BP_CACHE) && prior_valid_i) begin
      cur_prior_d = 1'b1;
    end else if (ev_prior_release || ev_release) begin
      cur_prior_d = 1'b0;
    end
    if (ev_ready && ((bp_q == BP_CPROG) || (bp_q == BP_PE) || (bp_q == BP_CEND))) begin
      main_cont_d = (bp_q == BP_CPROG);
    end else if ((state_q == ST_START) || (state_q == ST_OFFLINE)) begin
      main_cont_d = 1'b0;
    end
  end

  // A program whose confirm was dropped (buffer error): the predecessor's array program
  // of a cache sequence ends first (its status is read), then the die gets FFh.
  assign ecc_ardy_go = (state_q == ST_ECC) && ecc_ardy_q;
  assign ecc_ffh_go  = (state_q == ST_ECC) && !ecc_ardy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_ardy_q <= 1'b0;
      ecc_ffh_q  <= 1'b0;
    end else if (cut || (state_q == ST_START)) begin
      ecc_ardy_q <= 1'b0;
      ecc_ffh_q  <= 1'b0;
    end else if (din_drop_i) begin
      ecc_ardy_q <= prior_valid_i;
      ecc_ffh_q  <= 1'b1;
    end else begin
      if (ecc_ardy_go) begin
        ecc_ardy_q <= 1'b0;
      end
      if (ecc_ffh_go) begin
        ecc_ffh_q <= 1'b0;
      end
    end
  end

  // The op whose data out holds the read frames, for the completion of a read cut short.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_src_q <= 2'd0;
    end else if (alloc_done_i) begin
      rd_src_q <= {cur_prior_q, cur_pre_q};
    end
  end

  // The die's own time-out and a request to bring an offline die back ask for FFh; a
  // channel reset reaches every die once (a die already in its recovery reset, or offline,
  // ignores it).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_req_q <= 1'b0;
    end else if (cut_ffh || (rst_go && abort)) begin
      rst_req_q <= 1'b1;
    end else if (rst_go) begin
      rst_req_q <= 1'b0;
    end else if (ev_tmo_die || online_go) begin
      rst_req_q <= 1'b1;
    end else if (chan_flush_i && !in_recovery && !off_hold) begin
      rst_req_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      cur_pre_q   <= 1'b0;
      timeout_q   <= 1'b0;
      cur_prior_q <= 1'b0;
      main_cont_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      cur_pre_q   <= cur_pre_d;
      timeout_q   <= timeout_d;
      cur_prior_q <= cur_prior_d;
      main_cont_q <= main_cont_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bus jobs and busy purposes (idn_seq_die_jobs).
  // ---------------------------------------------------------------------------------------
  idn_seq_die_jobs u_jobs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_start_i   (state_q == ST_START),
      .rst_go_i     (rst_go),
      .rst_lun_i    (rst_lun_q),
      .rcv_feat_i   (regs_i.retry_feat_valid),
      .ready_i      (ev_ready),
      .alloc_done_i (alloc_done_i),
      .do_end_i     (do_end_go),
      .resume_i     (ev_resume),
      .susp_taken_i (susp_taken),
      .susp_end_i   (ev_susp_late),
      .ecc_ardy_i   (ecc_ardy_go),
      .ecc_ffh_i    (ecc_ffh_go),
      .kind_i       (cur_kind_i),
      .retry_i      (use_retry_i),
      .two_plane_i  (main_op_i.two_plane),
      .prior_valid_i(prior_valid_i),
      .chained_i    (main_chained),
      .rd_seq_i     (rd_seq),
      .pg_cache_i   (pg_cache),
      .cf_i         (ph_cf_i),
      .cf_cache_i   (ph_cf_cache_i),
      .end_rd_i     (chain_end_rd),
      .end_pe_i     (chain_end_pe),
      .ph_start_o   (ph_start),
      .ph_job_o     (ph_job),
      .ph_sc_idx_o  (ph_sc_idx),
      .ph_cache_o   (ph_cache),
      .ft_default_o (ft_default_q),
      .bp_o         (bp_q),
      .bp_poll_o    (poll_bp_o),
      .tmo_load_o   (tmo_load_q),
      .need_sr_o    (poll_need_sr_o)
  );

  // ---------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------
  assign state_o = state_q;
  // A program or erase that ended in its suspend latency reports as at its own ready.
  assign bp_o = ev_susp_late ? BP_PE : bp_q;
  assign cur_pre_o = cur_pre_q;
  assign cur_prior_o = cur_prior_q;
  assign main_cont_o = main_cont_q;
  assign rd_src_o = rd_src_q;
  assign ph_start_o = ph_start;
  assign ph_job_o = ph_job;
  assign ph_sc_idx_o = ph_sc_idx;
  assign ph_cache_o = ph_cache;
  assign ft_default_o = ft_default_q;
  assign poll_flush_o = ev_flush_busy || ev_recover_again;
  assign pe_wait_o = !cur_pre_q && (bp_q == BP_PE);
  assign susp_ended_o = ev_susp_ended;
  assign susp_late_o = ev_susp_late;
  assign ev_ready_o = ev_ready;
  assign ev_rst_fail_o = ev_timeout && (bp_q == BP_RESET);
  assign ev_end_o = ev_tmo_die || ev_flush_phase || ev_flush_busy || ev_flush_start || cut_end;
  assign ev_end_tmo_o = ev_tmo_die || adp_tmo_q || evt_timeout_i;
  assign ev_flush_chain_o = ev_flush_chain;
  assign ev_flush_resume_o = ev_flush_resume;
  assign ev_buf_ecc_o = din_drop_i && !cut;
  assign promote_o = chain_promote;
  assign pg_cont_o = main_chained;
  assign do_end_o = do_end_go && !cut_end;
  assign free_end_o = (state_q == ST_FREE_WAIT) && !free_pend_i;
  assign ev_release_o = ev_release;
  assign ev_resume_o = ev_resume;
  assign ev_pre_release_o = ev_resume || ev_flush_resume;
  assign ev_prior_release_o = ev_prior_release;
  assign done_last_o = done_last;
  assign offline_o = offline_q;
  assign ev_offline_o = (state_q == ST_OFFLINE);
  assign off_rel_o = (state_q == ST_OFFLINE);

  // Op fields the flow does not use.
  logic unused_ops;
  assign unused_ops = ^{main_op_i, next_op_i, prior_op_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_job_only_when_engine_idle :
  assert property (@(posedge clk_i) ph_start |-> ph_idle_i);
  assert_timed_out_die_waits_for_the_reset :
  assert property (@(posedge clk_i) (state_q == ST_RST_WAIT) |-> (done_pend_i != '0));
  assert_recovery_without_dones_only_when_idle :
  assert property (@(posedge clk_i) rst_go |-> ph_idle_i);
  assert_chain_wait_without_predecessor :
  assert property (@(posedge clk_i) (state_q == ST_CHAIN) |-> !prior_valid_i);
  assert_prior_data_out_only_with_predecessor :
  assert property (@(posedge clk_i) cur_prior_q |-> prior_valid_i);
  assert_no_suspend_in_a_cache_sequence :
  assert property (@(posedge clk_i) poll_leave_o |-> !prior_valid_i);
  assert_engine_idle_off_the_bus_states :
  assert property (@(posedge clk_i) ((state_q != ST_PHASE) && (state_q != ST_DOUT)) |-> ph_idle_i);
  assert_suspend_result_only_in_its_state :
  assert property (@(posedge clk_i) susp_done_i |-> (state_q == ST_SUSP));
  assert_offline_op_without_bus_job :
  assert property (@(posedge clk_i) (state_q == ST_OFFLINE) |-> (!ph_start && ph_idle_i));
  assert_offline_die_starts_no_op :
  assert property (@(posedge clk_i) (state_q == ST_START) |-> !offline_q);
  assert_offline_die_on_the_bus_only_for_its_reset :
  assert property (@(posedge clk_i)
    (offline_q && ((state_q == ST_PHASE) || (state_q == ST_BUSY))) |-> (bp_q == BP_RECOVER));
  assert_recovery_end_is_ready_or_timeout :
  assert property (@(posedge clk_i) recover_end |-> (poll_ready_i != poll_timeout_i));
  assert_recovery_feature_is_the_default :
  assert property (@(posedge clk_i)
    (rcv_feat_q && (state_q == ST_PHASE)) |-> (ft_default_q && (bp_q == BP_FEAT)));
  assert_recovery_feature_starts_no_reset :
  assert property (@(posedge clk_i) rcv_feat_end |-> !ev_tmo_die);
  assert_suspend_ended_only_for_program_or_erase :
  assert property (@(posedge clk_i)
    ev_susp_late |-> ((main_op_i.plane[0].op == NOP_PROGRAM) ||
                      (main_op_i.plane[0].op == NOP_ERASE)));
`endif

endmodule
