// idn_seq_die_ctx: the sequencer context of one die: the operation flow. Holds the die's
// operation (and a read that preempts its program or erase), decides the bus jobs of the
// operation and hands each to its phase engine (idn_seq_die_phase), waits off the bus
// between them (tR, tPROG, tBERS, tFEAT in idn_seq_die_poll; frames in
// idn_seq_die_frames), runs suspend and resume for a preempting read, turns time-outs into
// a channel reset, and sets the status of each completion. In a channel reset the die's
// operation in progress ends (NST_TIMEOUT for the die that timed out, NST_FLUSHED for the
// others) at its next point off the bus, and the die gets FFh, t_rst and a bounded ready
// poll; an operation past its array phase (data out, frame release, completions) finishes
// first and the FFh follows it. A channel reset flushes the adapter: the bus job in
// progress is cut (its ops dropped) and ends its operation (a read in data out reports
// its frames and the sectors reported by PEV_DOUT_END); PEV_TIMEOUT from the adapter is a
// time-out of the die.
// Latency: a job starts the cycle after its cause (op taken, ready, frames granted); the
// phase engine offers its first op the cycle after; status results come from PEV_STATUS.
// Handshakes: op_valid_i/op_ready_o (ready when the die can take the op), bus_req_o with
// pop_fire_i (the channel accepted pop_o), alloc_req_o/alloc_gnt_i (level/pulse),
// free_valid_o/free_ready_i and done_valid_o/done_ready_i (valid/ready).
// Ordering: dones of an operation leave plane 0 first; a preempting read's dones leave
// before the resumed program or erase's dones; after a time-out the die is reset (FFh)
// before the dones leave and before new work is taken.
module idn_seq_die_ctx #(
    parameter idn_cfg_pkg::idn_cfg_t CFG         = idn_cfg_pkg::CFG_DATACENTER,
    parameter int unsigned           CHANNEL     = 0,
    parameter int unsigned           LDIE        = 0,
    parameter type                   nand_op_t   = logic,
    parameter type                   nand_done_t = logic,
    parameter type                   phy_op_t    = logic
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t                                    regs_i,
    // Operation intake (already routed to this die)
    input  logic                                                      op_valid_i,
    output logic                                                      op_ready_o,
    input  nand_op_t                                                  op_i,
    // Bus: request, data phase (not a control phase), accepted op, op payload
    output logic                                                      bus_req_o,
    output logic                                                      bus_data_o,
    input  logic                                                      pop_fire_i,
    output phy_op_t                                                   pop_o,
    // Another die's control phase waits for the bus: end a data out phase early
    input  logic                                                      split_i,
    // Adapter events for this die
    input  logic                                                      evt_status_valid_i,
    input  logic                   [                             7:0] evt_status_i,
    input  logic                                                      evt_din_end_i,
    input  logic                                                      evt_din_ecc_i,
    input  logic                                                      evt_dout_end_i,
    input  logic                                                      evt_timeout_i,
    input  logic                   [  idn_cfg_pkg::tag_bits(CFG)-1:0] evt_tag_i,
    // Synchronized R/B of this die (1: ready)
    input  logic                                                      rb_i,
    // Frame allocation (reads)
    output logic                                                      alloc_req_o,
    input  logic                                                      alloc_gnt_i,
    input  logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_i,
    // Frame release (programs)
    output logic                                                      free_valid_o,
    input  logic                                                      free_ready_i,
    output logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] free_frame_o,
    // Channel reset: this die timed out (pulse); a channel reset starts (pulse)
    output logic                                                      tmo_o,
    input  logic                                                      chan_flush_i,
    input  logic                                                      flush_end_i,
    // Completions
    output logic                                                      done_valid_o,
    input  logic                                                      done_ready_i,
    output nand_done_t                                                done_o
);

  import idn_enc_pkg::*;
  import idn_seq_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FRAME_BITS = idn_cfg_pkg::frame_bits(CFG);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_seq_die_ctx: invalid configuration");
  end
  if ($bits(
          nand_op_t
      ) <= 1 || $bits(
          nand_done_t
      ) <= 1 || $bits(
          phy_op_t
      ) <= 1) begin : gen_type_check
    $error("idn_seq_die_ctx: type parameters must be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // States of the operation flow. ST_PHASE and ST_DOUT run a job of the phase engine.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,
    ST_PHASE,      // a command job (feature, read command, single command, program, erase)
    ST_BUSY,       // die busy: idn_seq_die_poll polls, watches R/B and the time-out
    ST_ALLOC,      // one frame per plane
    ST_DOUT,       // the data out job
    ST_DO_END,     // every sector of the read is reported (PEV_DOUT_END)
    ST_FREE_WAIT,  // program frames released
    ST_DONE,       // completions
    ST_PSTAT,      // start the per-plane status reads of a two-plane program or erase
    ST_RST_WAIT,   // the operation ended (time-out, channel reset): FFh when asked
    ST_CHAIN,      // cache sequence: wait (t_rcbsy / t_cbsy) for the continuation
    ST_SUSP,       // the suspend phase (idn_seq_die_susp) and its status byte
    ST_ECC         // a program's data-in met a buffer error: its array wait, then FFh
  } state_e;


  state_e state_q;
  state_e state_d;
  busy_e bp_q;
  busy_e bp_d;

  // Operations. main: the die's operation; pre: a read that preempts a program or erase.
  nand_op_t main_op;
  logic main_valid;
  nand_op_t pre_op;
  logic pre_valid;
  logic cur_pre_q;  // the jobs run for the preempting read
  logic cur_pre_d;
  nand_op_t cur_op;
  // Cache sequences. next: the continuation taken while the main op is in flight; prior:
  // the predecessor whose data out (reads) or completion (programs) is still due.
  nand_op_t next_op;
  logic next_valid;
  nand_op_t prior_op;
  logic prior_valid;
  logic cur_prior_q;  // the data out runs for the predecessor
  logic cur_prior_d;
  logic main_cont_q;  // the main program continues after this busy wait (15h sent)
  logic main_cont_d;

  logic rst_req_q;  // a channel reset asks this die for FFh

  logic ft_default_q;  // feature write restores the default
  logic ft_default_d;
  logic tmo_load_q;  // load the time-out when the busy wait starts
  logic tmo_load_d;
  logic timeout_q;  // a time-out or a channel reset ended the operation
  logic timeout_d;

  // Status.
  logic [7:0] main_sr;
  logic [7:0] pre_sr;
  logic [1:0] main_pf;  // FAIL per plane of the main program or erase
  logic main_pf_valid;
  logic [1:0] poll_pf;
  nand_status_e main_st;
  nand_status_e pre_st;
  nand_status_e prior_st;
  logic [7:0] prior_sr;
  logic [1:0] prior_pf;
  logic prior_pf_valid;
  logic [1:0] poll_pfc;

  // Completions pending: [0] main plane 0, [1] main plane 1, [2] pre plane 0, [3] pre 1,
  // [4] prior plane 0, [5] prior plane 1.
  logic [5:0] done_pend;
  logic [5:0] done_sel;

  // Phase engine job request and result.
  logic ph_start;
  seq_job_e ph_job;
  opc_idx_e ph_sc_idx;
  logic ph_cache;
  logic ph_done;
  logic [1:0][FRAME_BITS-1:0] rd_frame;
  logic alloc_done;
  logic rd_alloc;  // the read of the data out holds its frames
  logic rd_all;  // every sector of that read is reported
  logic [1:0][idn_cfg_pkg::sector_bits(CFG):0] rd_jobs;
  logic [1:0] rd_src_q;  // whose data out: 0 main, 1 preempting read, 2 prior op
  logic free_pend;
  logic pg_start;

  // Busy wait results.
  logic poll_ready;
  logic poll_timeout;
  logic poll_can_leave;
  logic poll_can_abandon;
  logic poll_busy_seen;
  logic poll_leave;
  logic [7:0] poll_sr;

  nand_op_e cur_kind;
  logic use_retry;
  logic susp_ok;
  logic busy_need_sr;

  // Suspend phase and program confirm hold.
  logic susp_done;
  logic susp_taken;
  logic susp_first_cmd;
  logic susp_bus_req;
  logic susp_stat_wait;
  logic susp_suspended;
  logic ev_susp_ended;  // the suspend found the program or erase ended (ready)
  logic ev_susp_back;  // neither: the busy wait goes on
  logic [7:0] susp_sr;
  phy_op_t susp_pop;
  logic ph_fire;
  logic din_bus_req;
  phy_op_t din_pop;
  logic din_ecc;

  assign cur_op = cur_pre_q ? pre_op : (cur_prior_q ? prior_op : main_op);
  assign cur_kind = cur_op.plane[0].op;
  assign use_retry = (cur_op.plane[0].retry_idx != '0) && regs_i.retry_feat_valid;
  assign susp_ok   = regs_i.suspend_en && regs_i.opcode_valid[OPC_SUSPEND] &&
                     regs_i.opcode_valid[OPC_RESUME];

  // ---------------------------------------------------------------------------------------
  // Cache sequences (idn_seq_die_chain).
  // ---------------------------------------------------------------------------------------
  logic  rd_chain_head;  // the read at ready waits for its continuation
  logic  pg_cache;  // the program at its start is confirmed with 15h
  logic  rd_seq;  // the continuation is the next page of the predecessor's block(s)
  logic  chain_promote;
  logic  chain_end_rd;  // 3Fh for the read in the chain
  logic  chain_end_plain;  // the head read's plain data out
  logic  chain_end_pe;  // wait for the array after the last 15h
  logic  ev_flush_chain;  // a channel reset ends the chain at its wait
  logic  ev_flush_start;  // a channel reset before the continuation's first job
  logic  main_chained;  // the main op is a continuation (started by a cache command)
  busy_e bp_poll;  // purpose of a busy wait that starts now
  busy_e bp_stat;  // purpose of the busy wait, as the statuses read it
  logic  ecc_ardy_q;  // a dropped program waits for its predecessor's array first
  logic  ecc_ffh_q;  // a dropped program's FFh is due
  logic  ecc_ardy_go;
  logic  ecc_ffh_go;
  logic  din_drop;  // the confirm is not sent: the data-in met a buffer error

  idn_seq_die_chain #(
      .CFG      (CFG),
      .nand_op_t(nand_op_t)
  ) u_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .regs_i       (regs_i),
      .main_op_i    (main_op),
      .next_op_i    (next_op),
      .next_valid_i (next_valid),
      .prior_op_i   (prior_op),
      .wait_i       (state_q == ST_CHAIN),
      .wait_enter_i ((state_d == ST_CHAIN) && (state_q != ST_CHAIN)),
      .start_i      (state_q == ST_START),
      .head_i       ((state_q == ST_IDLE) && main_valid),
      .rst_req_i    (rst_req_q),
      .cur_pre_i    (cur_pre_q),
      .cur_kind_i   (cur_kind),
      .cur_retry_i  (use_retry),
      .rd_head_o    (rd_chain_head),
      .pg_cache_o   (pg_cache),
      .rd_seq_o     (rd_seq),
      .promote_o    (chain_promote),
      .end_rd_o     (chain_end_rd),
      .end_plain_o  (chain_end_plain),
      .end_pe_o     (chain_end_pe),
      .flush_chain_o(ev_flush_chain),
      .flush_start_o(ev_flush_start),
      .chained_o    (main_chained)
  );

  // The busy waits of a dropped program, as the poller knows them: the predecessor's array
  // (SR_ARDY, as after the last 15h) and the FFh (t_rst, timeout_misc).
  always_comb begin : poll_purpose
    if (chain_end_pe || ecc_ardy_go) begin
      bp_poll = BP_CEND;
    end else if (susp_taken) begin
      bp_poll = BP_SUSPEND;
    end else if (bp_q == BP_BUF_ARDY) begin
      bp_poll = BP_CEND;
    end else if (bp_q == BP_BUF_ECC) begin
      bp_poll = BP_RESET;
    end else begin
      bp_poll = bp_q;
    end
  end

  // To the statuses the predecessor's array wait reads like a cache program's 15h ready:
  // SR_FAIL (78h per plane) is the predecessor's result.
  assign bp_stat = (bp_q == BP_BUF_ARDY) ? BP_CPROG : bp_q;

  // Program and erase report the status register (a cache program's 15h only when its
  // predecessor's result is due); read, reset, suspend need only ready.
  assign busy_need_sr = (bp_poll == BP_PE) || (bp_poll == BP_CEND) ||
                        ((bp_poll == BP_CPROG) && prior_valid);

  // ---------------------------------------------------------------------------------------
  // Events of the flow.
  // ---------------------------------------------------------------------------------------
  logic ev_timeout;  // the busy wait timed out
  logic ev_tmo_die;  // an operation timed out: a channel reset starts
  logic ev_ready;  // the die is ready
  logic [7:0] ev_sr;  // ... and its status byte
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

  assign ev_timeout = (state_q == ST_BUSY) && poll_timeout;
  // A reset command that does not become ready ends with NST_RST_FAIL; a recovery reset
  // that does not become ready ends the wait (the die stays, its next operation times out).
  assign ev_tmo_die = ev_timeout && (bp_q != BP_RECOVER) && (bp_q != BP_RESET);
  // A suspend that found the program or erase ended is its ready: the byte is its result.
  assign ev_ready = ((state_q == ST_BUSY) && poll_ready) || ev_susp_ended;
  assign ev_sr = ev_susp_ended ? susp_sr : poll_sr;
  assign done_fire = done_valid_o && done_ready_i;
  assign done_last = (state_q == ST_DONE) && done_fire && ((done_pend & ~done_sel) == '0);
  assign done_last_prior = done_last && (done_sel[5:4] != '0);
  assign ev_prior_release = (state_q == ST_DONE) && done_fire && (done_sel[5:4] != '0) &&
                            ((done_pend[5:4] & ~done_sel[5:4]) == '0);
  assign ev_resume = done_last && !done_last_prior && !timeout_q && cur_pre_q && !rst_req_q;
  assign ev_flush_resume = done_last && !done_last_prior && !timeout_q && cur_pre_q && rst_req_q;
  assign ev_release = done_last && !done_last_prior && (timeout_q || !cur_pre_q);
  assign in_recovery = (bp_q == BP_RECOVER) && ((state_q == ST_PHASE) || (state_q == ST_BUSY));
  // The default feature write after a complete read does not end the read.
  assign flush_ok        = rst_req_q && (bp_q != BP_RECOVER) && (bp_q != BP_RESET) &&
                           (bp_q != BP_BUF_ECC) &&
                           (bp_q != BP_PSTAT) && !((bp_q == BP_FEAT) && ft_default_q);
  assign ev_flush_phase = (state_q == ST_PHASE) && ph_done && flush_ok;
  assign ev_flush_busy   = (state_q == ST_BUSY) && flush_ok && poll_can_abandon &&
                           !poll_ready && !poll_timeout;
  assign rst_go          = (((state_q == ST_IDLE) || (state_q == ST_START) ||
                             (state_q == ST_RST_WAIT)) && rst_req_q) ||
                           ev_flush_busy || ev_flush_resume || ev_flush_chain;
  assign recover_end = (state_q == ST_BUSY) && (bp_q == BP_RECOVER) && (poll_ready || poll_timeout);
  assign pg_start = (state_q == ST_START) && (cur_kind == NOP_PROGRAM) && !rst_req_q;
  assign tmo_o = ev_tmo_die || evt_timeout_i;

  // ---------------------------------------------------------------------------------------
  // Channel flush: the bus job in progress (or starting) when the flush begins is cut; the
  // adapter drops its ops. A cut FFh is sent again; a cut first job of an op or of a reset
  // op runs again after the reset; a cut default feature write after a complete read
  // leaves the read's completions as they are; any other cut job ends its op.
  // ---------------------------------------------------------------------------------------
  logic   abort;
  logic   do_end_go;  // the read's sectors are all reported
  logic   cut;  // a bus job is cut
  logic   cut_ffh;
  logic   cut_first;
  logic   cut_keep;
  logic   cut_end;  // ... and its op ends
  logic   adp_tmo_q;  // the adapter timed out on this die's op
  state_e cut_state;

  assign abort = chan_flush_i;
  assign do_end_go = (state_q == ST_DO_END) && rd_all;
  assign cut = abort && ((state_q == ST_PHASE) || (state_q == ST_DOUT) || (state_q == ST_SUSP) ||
                         ((state_q == ST_DO_END) && !rd_all) || ph_start);
  assign cut_ffh = cut && (rst_go || ((state_q == ST_PHASE) && (bp_q == BP_RECOVER)));
  assign cut_first = cut && !cut_ffh &&
                     ((state_q == ST_START) || ((state_q == ST_PHASE) && (bp_q == BP_RESET)));
  assign cut_keep = cut && !cut_ffh && !cut_first &&
                    (((state_q == ST_PHASE) && (bp_q == BP_FEAT) && ft_default_q) ||
                     (do_end_go && use_retry));
  assign cut_end = cut && !cut_ffh && !cut_first && !cut_keep;

  always_comb begin : cut_next_state
    if (cut_first) begin
      cut_state = ST_START;
    end else if (cut_ffh && (state_q == ST_IDLE)) begin
      cut_state = ST_IDLE;
    end else if (cut_ffh && (state_q == ST_START)) begin
      cut_state = ST_START;
    end else if (cut_ffh && (state_q == ST_PHASE) && (done_pend == '0)) begin
      cut_state = ST_IDLE;
    end else begin
      cut_state = ST_RST_WAIT;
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

  // ---------------------------------------------------------------------------------------
  // Operation slots and completions.
  // ---------------------------------------------------------------------------------------
  idn_seq_die_slots #(
      .CFG        (CFG),
      .nand_op_t  (nand_op_t),
      .nand_done_t(nand_done_t)
  ) u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .op_valid_i      (op_valid_i),
      .op_ready_o      (op_ready_o),
      .op_i            (op_i),
      .main_op_o       (main_op),
      .main_valid_o    (main_valid),
      .pre_op_o        (pre_op),
      .pre_valid_o     (pre_valid),
      .next_op_o       (next_op),
      .next_valid_o    (next_valid),
      .prior_op_o      (prior_op),
      .prior_valid_o   (prior_valid),
      .idle_i          (state_q == ST_IDLE),
      .main_release_i  (ev_release),
      .pre_release_i   (ev_resume || ev_flush_resume),
      .cur_pre_i       (cur_pre_q),
      .promote_i       (chain_promote),
      .prior_release_i (ev_prior_release),
      .done_active_i   (state_q == ST_DONE),
      .done_pend_i     (done_pend),
      .done_sel_o      (done_sel),
      .main_st_i       (main_st),
      .pre_st_i        (pre_st),
      .main_sr_i       (main_sr),
      .pre_sr_i        (pre_sr),
      .main_pf_i       (main_pf),
      .main_pf_valid_i (main_pf_valid),
      .prior_st_i      (prior_st),
      .prior_sr_i      (prior_sr),
      .prior_pf_i      (prior_pf),
      .prior_pf_valid_i(prior_pf_valid),
      .rd_src_i        (rd_src_q),
      .rd_alloc_i      (rd_alloc),
      .rd_frame_i      (rd_frame),
      .rd_jobs_i       (rd_jobs),
      .done_valid_o    (done_valid_o),
      .done_ready_i    (done_ready_i),
      .done_o          (done_o)
  );

  // ---------------------------------------------------------------------------------------
  // Frames: read allocation and program release.
  // ---------------------------------------------------------------------------------------
  assign alloc_req_o = (state_q == ST_ALLOC);

  idn_seq_die_frames #(
      .CFG      (CFG),
      .nand_op_t(nand_op_t)
  ) u_frames (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .main_op_i     (main_op),
      .pg_start_i    (pg_start),
      .evt_din_end_i (evt_din_end_i),
      .rel_all_i     (flush_end_i || din_drop),
      .free_pend_o   (free_pend),
      .rd_two_plane_i(cur_op.two_plane),
      .alloc_req_i   (alloc_req_o),
      .alloc_gnt_i   (alloc_gnt_i),
      .alloc_frame_i (alloc_frame_i),
      .alloc_done_o  (alloc_done),
      .rd_frame_o    (rd_frame),
      .rd_op_i       (cur_op),
      .evt_dout_end_i(evt_dout_end_i),
      .evt_tag_i     (evt_tag_i),
      .rd_clear_i    (done_last),
      .rd_alloc_o    (rd_alloc),
      .rd_all_o      (rd_all),
      .rd_jobs_o     (rd_jobs),
      .free_valid_o  (free_valid_o),
      .free_ready_i  (free_ready_i),
      .free_frame_o  (free_frame_o)
  );

  // ---------------------------------------------------------------------------------------
  // Busy wait: status polling, R/B and time-outs in idn_seq_die_poll.
  // ---------------------------------------------------------------------------------------
  logic    poll_start;
  logic    poll_bus_req;
  phy_op_t poll_pop;
  logic    ph_bus_req;
  phy_op_t ph_pop;
  logic    suspend_now;
  logic    poll_load;

  // Suspend limits and the suspend phase (idn_seq_die_susp).
  idn_seq_die_susp #(
      .CFG     (CFG),
      .CHANNEL (CHANNEL),
      .LDIE    (LDIE),
      .phy_op_t(phy_op_t)
  ) u_susp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_i            (regs_i),
      .rb_i              (rb_i),
      .op_start_i        (state_q == ST_START),
      .pe_wait_i         (!cur_pre_q && (bp_q == BP_PE)),
      .pre_valid_i       (pre_valid),
      .prior_valid_i     (prior_valid),
      .susp_ok_i         (susp_ok),
      .start_i           (poll_leave),
      .resume_i          (ev_resume),
      .busy_seen_i       (poll_busy_seen),
      .abort_i           (abort),
      .suspend_o         (suspend_now),
      .done_o            (susp_done),
      .suspended_o       (susp_suspended),
      .sr_o              (susp_sr),
      .bus_req_o         (susp_bus_req),
      .pop_fire_i        (pop_fire_i && susp_bus_req),
      .pop_o             (susp_pop),
      .first_cmd_o       (susp_first_cmd),
      .evt_status_valid_i(evt_status_valid_i),
      .evt_status_i      (evt_status_i),
      .stat_wait_o       (susp_stat_wait)
  );

  // The status byte after the suspend: not ready, the die suspends (the busy wait of the
  // suspend follows); ready, the program or erase had ended and the byte is its result.
  assign susp_taken = (state_q == ST_SUSP) && susp_done && susp_suspended;
  assign ev_susp_ended = (state_q == ST_SUSP) && susp_done && susp_sr[SR_RDY];
  assign ev_susp_back = (state_q == ST_SUSP) && susp_done && !susp_suspended && !susp_sr[SR_RDY];

  assign poll_start  = ((state_q == ST_PHASE) && ph_done && !ev_flush_phase) ||
                       (state_q == ST_PSTAT) || chain_end_pe || susp_taken || ev_susp_back ||
                       ecc_ardy_go;
  // The busy wait of a suspend loads its time-out; a wait that goes on after a suspend
  // that was not taken continues the operation's count.
  assign poll_load = (tmo_load_q && !ev_susp_back) || chain_end_pe || susp_taken || ecc_ardy_go;
  assign poll_leave = (state_q == ST_BUSY) && suspend_now && poll_can_leave && !rst_req_q;

  idn_seq_die_poll #(
      .CFG     (CFG),
      .CHANNEL (CHANNEL),
      .LDIE    (LDIE),
      .phy_op_t(phy_op_t)
  ) u_poll (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .start_i(poll_start),
      .load_i(poll_load),
      .bp_i(bp_poll),
      .erase_i(main_op.plane[0].op == NOP_ERASE),
      .enh_i(state_q == ST_PSTAT),
      .row_i({
        24'({main_op.plane[1].block, main_op.plane[1].page}),
        24'({main_op.plane[0].block, main_op.plane[0].page})
      }),
      .pre_i(cur_pre_q),
      .need_sr_i(busy_need_sr),
      .leave_i(poll_leave),
      .flush_i(ev_flush_busy),
      .abort_i(abort),
      .can_leave_o(poll_can_leave),
      .can_abandon_o(poll_can_abandon),
      .ready_o(poll_ready),
      .sr_o(poll_sr),
      .timeout_o(poll_timeout),
      .busy_seen_o(poll_busy_seen),
      .pf_o(poll_pf),
      .pfc_o(poll_pfc),
      .bus_req_o(poll_bus_req),
      .pop_fire_i(pop_fire_i && poll_bus_req),
      .pop_o(poll_pop),
      .evt_status_valid_i(evt_status_valid_i && !susp_stat_wait),
      .evt_status_i(evt_status_i),
      .rb_i(rb_i)
  );

  // ---------------------------------------------------------------------------------------
  // Phase engine. The poller asks for the bus only while the flow waits in ST_BUSY, when
  // the engine is idle.
  // ---------------------------------------------------------------------------------------
  logic ph_idle;

  idn_seq_die_phase #(
      .CFG      (CFG),
      .LDIE     (LDIE),
      .nand_op_t(nand_op_t),
      .phy_op_t (phy_op_t)
  ) u_phase (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .regs_i  (regs_i),
      .start_i (ph_start),
      .job_i   (ph_job),
      .sc_idx_i(ph_sc_idx),
      .cache_i (ph_cache),

      .ft_default_i(ft_default_q),
      .split_i     (split_i),
      .abort_i     (abort || din_drop),
      .idle_o      (ph_idle),
      .done_o      (ph_done),
      .op_i        (cur_op),
      .rd_frame_i  (rd_frame),
      .bus_req_o   (ph_bus_req),
      .bus_data_o  (bus_data_o),
      .pop_fire_i  (ph_fire),
      .pop_o       (ph_pop)
  );

  // Program confirms wait for the data-in ends (idn_seq_die_din).
  idn_seq_die_din #(
      .CFG     (CFG),
      .phy_op_t(phy_op_t)
  ) u_din (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (pg_start),
      .prog_i       ((state_q == ST_PHASE) && (cur_kind == NOP_PROGRAM)),
      .abort_i      (abort),
      .evt_din_end_i(evt_din_end_i),
      .evt_din_ecc_i(evt_din_ecc_i),
      .eng_req_i    (ph_bus_req),
      .eng_pop_i    (ph_pop),
      .eng_fire_o   (ph_fire),
      .bus_req_o    (din_bus_req),
      .pop_o        (din_pop),
      .pop_fire_i   (pop_fire_i && ph_bus_req),
      .drop_o       (din_drop),
      .ecc_o        (din_ecc)
  );

  assign bus_req_o = din_bus_req || poll_bus_req || susp_bus_req;
  assign pop_o     = poll_bus_req ? poll_pop : (susp_bus_req ? susp_pop : din_pop);

  // ---------------------------------------------------------------------------------------
  // Job requests: which bus job follows what.
  // ---------------------------------------------------------------------------------------
  always_comb begin : job_request
    ph_start  = 1'b0;
    ph_job    = JOB_SINGLE;
    ph_sc_idx = OPC_RESET;
    ph_cache  = 1'b0;
    if (rst_go) begin
      ph_start = 1'b1;
    end else if ((state_q == ST_START) && main_chained && (cur_kind == NOP_READ)) begin
      // The continuation's cache read: 31h alone for the next page, else its address.
      ph_start  = 1'b1;
      ph_job    = rd_seq ? JOB_SINGLE : JOB_READ;
      ph_sc_idx = OPC_READ_CACHE_SEQ;
      ph_cache  = 1'b1;
    end else if (state_q == ST_START) begin
      ph_start = 1'b1;
      ph_cache = pg_cache;
      unique case (cur_kind)
        NOP_READ:    ph_job = use_retry ? JOB_FEAT : JOB_READ;
        NOP_PROGRAM: ph_job = JOB_PROG;
        NOP_ERASE:   ph_job = JOB_ERASE;
        default:     ph_job = JOB_SINGLE;
      endcase
    end else if (chain_end_rd) begin
      ph_start  = 1'b1;
      ph_sc_idx = OPC_READ_CACHE_END;
    end else if (ecc_ffh_go) begin
      ph_start  = 1'b1;
      ph_sc_idx = OPC_RESET;
    end else if (ev_ready) begin
      unique case (bp_q)
        BP_FEAT: begin
          ph_start = !ft_default_q;
          ph_job   = JOB_READ;
        end
        BP_SUSPEND: begin
          ph_start = 1'b1;
          ph_job   = use_retry ? JOB_FEAT : JOB_READ;
        end
        default: ph_start = 1'b0;
      endcase
    end else if (alloc_done) begin
      ph_start = 1'b1;
      ph_job   = JOB_DOUT;
    end else if (do_end_go) begin
      ph_start = use_retry;
      ph_job   = JOB_FEAT;
    end else if (ev_resume) begin
      ph_start  = 1'b1;
      ph_sc_idx = OPC_RESUME;
    end
  end

  // The kind of feature write: the retry entry before a read, the default after it.
  always_comb begin : feature_kind
    ft_default_d = ft_default_q;
    if (state_q == ST_START) begin
      ft_default_d = 1'b0;
    end else if (ev_ready && (bp_q == BP_SUSPEND)) begin
      ft_default_d = 1'b0;
    end else if (do_end_go && use_retry) begin
      ft_default_d = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flow state.
  // ---------------------------------------------------------------------------------------
  always_comb begin : next_state
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (rst_req_q) begin
          state_d = ST_PHASE;
        end else if (main_valid) begin
          state_d = ST_START;
        end
      end
      ST_START:    state_d = ST_PHASE;
      ST_PHASE: begin
        if (din_drop) begin
          state_d = ST_ECC;
        end else if (ph_done) begin
          state_d = ev_flush_phase ? ST_RST_WAIT : ST_BUSY;
        end
      end
      // A time-out wins over ready, ready over a channel reset, a channel reset over a
      // suspend.
      ST_BUSY: begin
        if (recover_end) begin
          state_d = (done_pend != '0) ? ST_DONE : ST_IDLE;
        end else if (ev_tmo_die) begin
          state_d = ST_RST_WAIT;
        end else if (ev_timeout) begin
          state_d = ST_DONE;
        end else if (ev_flush_busy) begin
          state_d = ST_PHASE;
        end else if (poll_leave) begin
          state_d = ST_SUSP;
        end else if (ev_ready) begin
          unique case (bp_q)
            BP_READ:     state_d = rd_chain_head ? ST_CHAIN : ST_ALLOC;
            BP_CACHE:    state_d = ST_ALLOC;
            BP_PE:       state_d = main_op.two_plane ? ST_PSTAT : ST_FREE_WAIT;
            BP_CEND:     state_d = main_op.two_plane ? ST_PSTAT : ST_FREE_WAIT;
            BP_CPROG:    state_d = (main_op.two_plane && prior_valid) ? ST_PSTAT : ST_FREE_WAIT;
            BP_PSTAT:    state_d = ecc_ffh_q ? ST_ECC : ST_FREE_WAIT;
            BP_BUF_ARDY: state_d = main_op.two_plane ? ST_PSTAT : ST_ECC;
            BP_BUF_ECC:  state_d = ST_FREE_WAIT;
            BP_FEAT:     state_d = ft_default_q ? ST_DONE : ST_PHASE;
            BP_SUSPEND:  state_d = ST_PHASE;
            default:     state_d = ST_DONE;
          endcase
        end
      end
      ST_ALLOC:    if (alloc_done) state_d = ST_DOUT;
      ST_DOUT:     if (ph_done) state_d = ST_DO_END;
      ST_DO_END:   if (rd_all) state_d = use_retry ? ST_PHASE : ST_DONE;
      ST_FREE_WAIT: begin
        if (!free_pend) begin
          state_d = (main_cont_q && !prior_valid) ? ST_CHAIN : ST_DONE;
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
          state_d = main_op.two_plane ? ST_PSTAT : ST_FREE_WAIT;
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

  // What the die is busy with after the job that starts, and the time-out load. A resume
  // continues the program or erase's time-out count from where the suspend left it.
  always_comb begin : busy_purpose
    bp_d       = bp_q;
    tmo_load_d = tmo_load_q;
    if (state_q == ST_START) begin
      tmo_load_d = 1'b1;
    end
    if (ev_ready && main_op.two_plane &&
        ((bp_q == BP_PE) || (bp_q == BP_CEND) || (bp_q == BP_BUF_ARDY) ||
         ((bp_q == BP_CPROG) && prior_valid))) begin
      bp_d       = BP_PSTAT;
      tmo_load_d = 1'b1;
    end
    if (chain_end_pe) begin
      bp_d = BP_CEND;
    end
    if (susp_taken) begin
      bp_d       = BP_SUSPEND;
      tmo_load_d = 1'b1;
    end
    if (ecc_ardy_go) begin
      bp_d = BP_BUF_ARDY;
    end
    if (ph_start) begin
      unique case (ph_job)
        JOB_FEAT: begin
          bp_d       = BP_FEAT;
          tmo_load_d = 1'b1;
        end
        JOB_READ:  bp_d = ph_cache ? BP_CACHE : BP_READ;
        JOB_PROG:  bp_d = ph_cache ? BP_CPROG : BP_PE;
        JOB_ERASE: bp_d = BP_PE;
        JOB_DOUT:  bp_d = bp_q;
        default: begin
          unique case (ph_sc_idx)
            OPC_RESUME: begin
              bp_d       = BP_PE;
              tmo_load_d = 1'b0;
            end
            OPC_READ_CACHE_SEQ, OPC_READ_CACHE_END: begin
              bp_d = BP_CACHE;
            end
            OPC_RESET: begin
              bp_d       = rst_go ? BP_RECOVER : (ecc_ffh_go ? BP_BUF_ECC : BP_RESET);
              tmo_load_d = 1'b1;
            end
            default: begin
              bp_d       = rst_go ? BP_RECOVER : BP_RESET;
              tmo_load_d = 1'b1;
            end
          endcase
        end
      endcase
    end
  end

  // Which operation the jobs run for, and whether a time-out ended it.
  always_comb begin : operation_select
    cur_pre_d = cur_pre_q;
    timeout_d = timeout_q;
    if ((state_q == ST_IDLE) && main_valid) begin
      cur_pre_d = 1'b0;
      timeout_d = 1'b0;
    end else if (ev_timeout || ev_flush_phase || ev_flush_busy || ev_flush_resume ||
                 ev_flush_chain || ev_flush_start || cut_end) begin
      timeout_d = 1'b1;
    end else if (poll_leave) begin
      cur_pre_d = 1'b1;
    end else if (ev_susp_ended || ev_susp_back) begin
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
    if (ev_ready && (bp_q == BP_CACHE) && prior_valid) begin
      cur_prior_d = 1'b1;
    end else if (ev_prior_release || ev_release) begin
      cur_prior_d = 1'b0;
    end
    if (ev_ready && ((bp_q == BP_CPROG) || (bp_q == BP_PE) || (bp_q == BP_CEND))) begin
      main_cont_d = (bp_q == BP_CPROG);
    end else if (state_q == ST_START) begin
      main_cont_d = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Statuses and pending completions.
  // ---------------------------------------------------------------------------------------
  idn_seq_die_status u_status (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .main_two_i(main_op.two_plane),
      .pre_two_i(pre_op.two_plane),
      .prior_two_i(prior_op.two_plane),
      .cur_two_i(cur_op.two_plane),
      .prior_valid_i(prior_valid),
      .cur_pre_i(cur_pre_q && !ev_susp_ended),
      .cur_prior_i(cur_prior_q),
      .ev_rst_fail_i(ev_timeout && (bp_q == BP_RESET)),
      .ev_end_i(ev_tmo_die || ev_flush_phase || ev_flush_busy || ev_flush_start || cut_end),
      .ev_end_tmo_i(ev_tmo_die || adp_tmo_q || evt_timeout_i),
      .ev_flush_main_i(ev_flush_chain),
      .ev_flush_resume_i(ev_flush_resume),
      .ev_ready_i(ev_ready),
      .bp_i(bp_stat),
      .promote_i(chain_promote),
      .ev_buf_ecc_i(din_drop && !cut),
      .op_start_i(state_q == ST_START),
      .do_end_i(do_end_go && !cut_end),
      .free_end_i((state_q == ST_FREE_WAIT) && !free_pend),
      .main_cont_i(main_cont_q),
      .done_fire_i((state_q == ST_DONE) && done_fire),
      .done_sel_i(done_sel),
      .poll_sr_i(ev_sr),
      .poll_pf_i(poll_pf),
      .poll_pfc_i(poll_pfc),
      .done_pend_o(done_pend),
      .main_st_o(main_st),
      .pre_st_o(pre_st),
      .prior_st_o(prior_st),
      .main_sr_o(main_sr),
      .pre_sr_o(pre_sr),
      .prior_sr_o(prior_sr),
      .main_pf_o(main_pf),
      .main_pf_valid_o(main_pf_valid),
      .prior_pf_o(prior_pf),
      .prior_pf_valid_o(prior_pf_valid)
  );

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
    end else if (din_drop) begin
      ecc_ardy_q <= prior_valid;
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
    end else if (alloc_done) begin
      rd_src_q <= {cur_prior_q, cur_pre_q};
    end
  end

  // A channel reset reaches every die once; a die already in its recovery reset ignores it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_req_q <= 1'b0;
    end else if (cut_ffh || (rst_go && abort)) begin
      rst_req_q <= 1'b1;
    end else if (rst_go) begin
      rst_req_q <= 1'b0;
    end else if (chan_flush_i && !in_recovery) begin
      rst_req_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      bp_q         <= BP_READ;
      cur_pre_q    <= 1'b0;

      ft_default_q <= 1'b0;
      tmo_load_q   <= 1'b0;
      timeout_q    <= 1'b0;
      cur_prior_q  <= 1'b0;
      main_cont_q  <= 1'b0;
    end else begin
      state_q      <= state_d;
      bp_q         <= bp_d;
      cur_pre_q    <= cur_pre_d;

      ft_default_q <= ft_default_d;
      tmo_load_q   <= tmo_load_d;
      timeout_q    <= timeout_d;
      cur_prior_q  <= cur_prior_d;
      main_cont_q  <= main_cont_d;
    end
  end

  // Register fields and op flags this context does not use (preempt is decided by the
  // intake slot; a preempting read never chains).
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, din_ecc, cur_op.preempt, cur_op.cache_next, main_op.preempt,
                           pre_op.preempt, pre_op.cache_next, next_op, prior_op};

`ifndef SYNTHESIS
  // The first command of the suspend phase follows R/B until it is accepted (its opcode).
  default disable iff (!rst_ni); assert_bus_req_held_until_fire :
  assert property (@(posedge clk_i) (bus_req_o && !pop_fire_i && !abort) |=> (bus_req_o && ($stable(
      pop_o
  ) || susp_first_cmd)));
  assert_fire_only_when_requested :
  assert property (@(posedge clk_i) pop_fire_i |-> bus_req_o);
  assert_alloc_req_held_until_grant :
  assert property (@(posedge clk_i) (alloc_req_o && !alloc_gnt_i) |=> alloc_req_o);
  assert_poll_and_phase_not_both_on_bus :
  assert property (@(posedge clk_i) $onehot0({poll_bus_req, ph_bus_req, susp_bus_req}));
  assert_suspend_phase_only_in_its_state :
  assert property (@(posedge clk_i) susp_bus_req |-> (state_q == ST_SUSP));
  assert_job_only_when_engine_idle :
  assert property (@(posedge clk_i) ph_start |-> ph_idle);
  assert_timed_out_die_waits_for_the_reset :
  assert property (@(posedge clk_i) (state_q == ST_RST_WAIT) |-> (done_pend != '0));
  assert_recovery_without_dones_only_when_idle :
  assert property (@(posedge clk_i) rst_go |-> ph_idle);
  assert_chain_wait_without_predecessor :
  assert property (@(posedge clk_i) (state_q == ST_CHAIN) |-> !prior_valid);
  assert_prior_data_out_only_with_predecessor :
  assert property (@(posedge clk_i) cur_prior_q |-> prior_valid);
  assert_no_suspend_in_a_cache_sequence :
  assert property (@(posedge clk_i) poll_leave |-> !prior_valid);
  assert_engine_idle_off_the_bus_states :
  assert property (@(posedge clk_i) ((state_q != ST_PHASE) && (state_q != ST_DOUT)) |-> ph_idle);
`endif

endmodule
