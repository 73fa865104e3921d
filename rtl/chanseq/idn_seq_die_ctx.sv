// idn_seq_die_ctx: the sequencer context of one die. Connects the units that run the die's
// operations: the slots and completions (idn_seq_die_slots), the operation flow
// (idn_seq_die_flow, with its bus jobs and cache sequence decisions), the phase engine
// (idn_seq_die_phase) behind the program confirm hold (idn_seq_die_din), the busy wait
// (idn_seq_die_poll), the suspend (idn_seq_die_susp), the frames (idn_seq_die_frames) and
// the statuses (idn_seq_die_status), and offers one bus op at a time from the engine, the
// poller or the suspend phase. A busy wait past its time-out resets this die alone (FFh,
// t_rst, a bounded ready poll). In a channel reset (PEV_TIMEOUT from the adapter, a bus
// fault) the die's operation in progress ends at its next point off the bus and the die
// gets FFh the same way. A die whose recovery reset fails is offline: its ops end
// NST_OFFLINE at once, with no bus cycle, until online_i resets it and it is ready. R/B
// that disagrees with the status pulses rb_fault_o; the wait goes on by polling.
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
    // ... with read bytes owed (PEV_DATA_BYTES_OWED): the ops before them reached the PHY
    input  logic                                                      evt_tmo_bytes_i,
    input  logic                   [  idn_cfg_pkg::tag_bits(CFG)-1:0] evt_tag_i,
    // Synchronized R/B of this die (1: ready); R/B disagreed with the status (pulse)
    input  logic                                                      rb_i,
    output logic                                                      rb_fault_o,
    // Time-out prescaler tick of the channel
    input  logic                                                      tmo_tick_i,
    // Frame allocation (reads)
    output logic                                                      alloc_req_o,
    output logic                                                      alloc_two_o,
    input  logic                                                      alloc_gnt_i,
    input  logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_i,
    input  logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] alloc_frame_p1_i,
    // Frame release (programs)
    output logic                                                      free_valid_o,
    input  logic                                                      free_ready_i,
    output logic                   [idn_cfg_pkg::frame_bits(CFG)-1:0] free_frame_o,
    // Channel reset: a bus fault on this die's op (pulse); a channel reset starts (pulse);
    // the adapter flush has ended (pulse)
    output logic                                                      tmo_o,
    input  logic                                                      chan_flush_i,
    input  logic                                                      flush_end_i,
    // Offline die: reset it and bring it back (pulse); the die is offline (level)
    input  logic                                                      online_i,
    output logic                                                      offline_o,
    // The die scheduler's program-pending hint (cache-program confirm wait)
    input  logic                                                      prog_pend_i,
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
  // Signals between the units of the context.
  // ---------------------------------------------------------------------------------------
  flow_e state;  // operation flow state (idn_seq_die_flow)
  busy_e bp_stat;
  logic abort;  // channel flush: the adapter drops the ops sent
  logic cur_pre;  // the jobs run for the preempting read
  logic cur_prior;  // the data out runs for the predecessor
  logic main_cont;  // the main program continues after this busy wait (15h sent)
  logic ft_default;  // feature write restores the default

  // Operations. main: the die's operation; pre: a read that preempts a program or erase.
  nand_op_t main_op;
  logic main_valid;
  logic slots_ready;
  logic intake_hold;  // an offered op waits: the engine runs a job with the main slot empty
  logic ph_idle;  // the phase engine runs no job
  nand_op_t pre_op;
  logic pre_valid;
  nand_op_t cur_op;
  // Cache sequences. next: the continuation taken while the main op is in flight; prior:
  // the predecessor whose data out (reads) or completion (programs) is still due.
  nand_op_t next_op;
  logic next_valid;
  nand_op_t prior_op;
  logic prior_valid;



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
  logic pg_late;  // a program confirmed now would chain (its continuation is in the slot)
  logic pg_wait;  // ... or, with the slot empty, may wait for it
  logic pg_cont;  // the main op continues a cache sequence (its predecessor in the array)
  logic ph_cf;  // the phase engine decides a program's confirm
  logic ph_cf_cache;  // ... 15h
  logic ph_done;
  logic [1:0][FRAME_BITS-1:0] rd_frame;
  logic alloc_done;
  logic rd_alloc;  // the read of the data out holds its frames
  logic rd_all;  // every sector of that read is reported
  logic [1:0][idn_cfg_pkg::sector_bits(CFG):0] rd_jobs;
  logic free_pend;
  logic pg_start;

  // Busy wait results.
  logic poll_ready;
  logic poll_timeout;
  logic poll_can_leave;
  logic poll_can_abandon;
  logic poll_busy_seen;
  logic poll_confirm_seen;
  logic rd_started;  // the array read of the op of the jobs is seen started on the die
  logic poll_leave;
  logic poll_start;
  logic poll_load;
  logic poll_flush;
  logic poll_need_sr;
  busy_e poll_bp;
  logic pe_wait;
  logic [1:0] rd_src;
  logic ev_ready;
  logic ev_rst_fail;
  logic ev_end;
  logic ev_end_tmo;
  logic ev_flush_chain;
  logic ev_flush_resume;
  logic ev_buf_ecc;
  logic chain_promote;
  logic do_end;
  logic free_end;
  logic ev_release;
  logic ev_resume;
  logic ev_pre_release;
  logic ev_prior_release;
  logic done_last;
  logic din_drop;
  logic ev_offline;  // an op ends at once: the die is offline
  logic off_rel;  // ... a program's frames are released
  logic pst_again;
  logic [7:0] poll_sr;

  nand_op_e cur_kind;
  logic use_retry;
  logic susp_ok;

  // Suspend phase and program confirm hold.
  logic susp_done;
  logic susp_first_cmd;
  logic susp_bus_req;
  logic susp_stat_wait;
  logic susp_suspended;
  logic ev_susp_ended;  // the suspend found the program or erase ended (ready)
  logic ev_susp_late;  // ... after the suspend's busy (the status of the ready)
  logic susp_ended;  // the suspend phase's byte: ready with the array idle
  logic [7:0] ev_sr;  // the status byte of the ready
  logic [7:0] susp_sr;
  phy_op_t susp_pop;
  logic ph_fire;
  logic din_bus_req;
  phy_op_t din_pop;
  logic din_ecc;

  assign cur_op = cur_pre ? pre_op : (cur_prior ? prior_op : main_op);
  assign cur_kind = cur_op.plane[0].op;
  assign use_retry = (cur_op.plane[0].retry_idx != '0) && regs_i.retry_feat_valid;
  assign susp_ok   = regs_i.suspend_en && regs_i.opcode_valid[OPC_SUSPEND] &&
                     regs_i.opcode_valid[OPC_RESUME];

  // ---------------------------------------------------------------------------------------
  // Operation slots and completions. A job that runs with the main slot empty (the
  // recovery reset of a die whose operation has ended, in a channel reset or to bring it
  // back) takes the fields of its ops from that slot, and the engine holds each op stable
  // until the bus takes it, which a channel flush delays for its whole length: an op
  // offered meanwhile waits until the engine is idle.
  // ---------------------------------------------------------------------------------------
  assign intake_hold = !main_valid && !ph_idle;
  // The read's array read has reached the die: an event of the busy wait after the command
  // that starts its page read (30h; 31h or 00h-address-31h of a cache step; in the wait
  // after 3Fh the op's bit is set already, from its 31h). The op's slot keeps it.
  assign rd_started  = poll_confirm_seen && (state == ST_BUSY) && (cur_kind == NOP_READ) &&
                       ((bp_stat == BP_READ) || (bp_stat == BP_CACHE));
  assign op_ready_o = slots_ready && !intake_hold;

  idn_seq_die_slots #(
      .CFG        (CFG),
      .nand_op_t  (nand_op_t),
      .nand_done_t(nand_done_t)
  ) u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .op_valid_i      (op_valid_i && !intake_hold),
      .op_ready_o      (slots_ready),
      .op_i            (op_i),
      .main_op_o       (main_op),
      .main_valid_o    (main_valid),
      .pre_op_o        (pre_op),
      .pre_valid_o     (pre_valid),
      .next_op_o       (next_op),
      .next_valid_o    (next_valid),
      .prior_op_o      (prior_op),
      .prior_valid_o   (prior_valid),
      .idle_i          (state == ST_IDLE),
      .main_release_i  (ev_release),
      .pre_release_i   (ev_pre_release),
      .cur_pre_i       (cur_pre),
      .rd_started_i    (rd_started),
      .promote_i       (chain_promote),
      .prior_release_i (ev_prior_release),
      .done_active_i   (state == ST_DONE),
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
      .rd_src_i        (rd_src),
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
  assign alloc_req_o = (state == ST_ALLOC);
  assign alloc_two_o = cur_op.two_plane;

  idn_seq_die_frames #(
      .CFG      (CFG),
      .nand_op_t(nand_op_t)
  ) u_frames (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .main_op_i     (main_op),
      .pg_start_i    (pg_start),
      .evt_din_end_i (evt_din_end_i),
      .rel_all_i     (flush_end_i || din_drop || off_rel),
      .free_pend_o   (free_pend),
      .alloc_req_i   (alloc_req_o),
      .alloc_gnt_i   (alloc_gnt_i),
      .alloc_frame_i ({alloc_frame_p1_i, alloc_frame_i}),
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
  logic    poll_bus_req;
  phy_op_t poll_pop;
  logic    ph_bus_req;
  phy_op_t ph_pop;
  logic    suspend_now;
  logic    rb_use;  // R/B is wired and trusted for this die
  logic    susp_held;  // the suspend's byte shows the die suspended already (RDY, not ARDY)

  assign susp_held = susp_done && susp_suspended && susp_sr[SR_RDY];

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
      .rb_use_i          (rb_use),
      .op_start_i        (state == ST_START),
      .pe_wait_i         (pe_wait),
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
      .ended_o           (susp_ended),
      .sr_o              (susp_sr),
      .bus_req_o         (susp_bus_req),
      .pop_fire_i        (pop_fire_i && susp_bus_req),
      .pop_o             (susp_pop),
      .first_cmd_o       (susp_first_cmd),
      .evt_status_valid_i(evt_status_valid_i),
      .evt_status_i      (evt_status_i),
      .stat_wait_o       (susp_stat_wait)
  );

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
      .bp_i(poll_bp),
      .erase_i(main_op.plane[0].op == NOP_ERASE),
      .enh_i(state == ST_PSTAT),
      .row_i({
        24'({main_op.plane[1].block, main_op.plane[1].page}),
        24'({main_op.plane[0].block, main_op.plane[0].page})
      }),
      .pre_i(cur_pre),
      .need_sr_i(poll_need_sr),
      .start_rdy_i(susp_held),
      .start_sr_i(susp_sr),
      .tick_i(tmo_tick_i),
      .leave_i(poll_leave),
      .flush_i(poll_flush),
      .abort_i(abort),
      .can_leave_o(poll_can_leave),
      .can_abandon_o(poll_can_abandon),
      .ready_o(poll_ready),
      .sr_o(poll_sr),
      .timeout_o(poll_timeout),
      .busy_seen_o(poll_busy_seen),
      .confirm_seen_o(poll_confirm_seen),
      .pf_o(poll_pf),
      .pfc_o(poll_pfc),
      .rb_fault_o(rb_fault_o),
      .rb_use_o(rb_use),
      .bus_req_o(poll_bus_req),
      .pop_fire_i(pop_fire_i && poll_bus_req),
      .pop_o(poll_pop),
      .evt_status_valid_i(evt_status_valid_i && !susp_stat_wait),
      .evt_status_i(evt_status_i),
      .evt_tmo_bytes_i(evt_tmo_bytes_i),
      .rb_i(rb_i)
  );

  // ---------------------------------------------------------------------------------------
  // Phase engine. The poller asks for the bus only while the flow waits in ST_BUSY, when
  // the engine is idle.
  // ---------------------------------------------------------------------------------------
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

      .cache_late_i(pg_late),
      .cw_ok_i     (pg_wait),
      .cont_i      (pg_cont),
      .cf_o        (ph_cf),
      .cf_cache_o  (ph_cf_cache),
      .ft_default_i(ft_default),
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
      .prog_i       ((state == ST_PHASE) && (cur_kind == NOP_PROGRAM)),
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
  // Operation flow (idn_seq_die_flow).
  // ---------------------------------------------------------------------------------------
  assign abort     = chan_flush_i;
  assign ev_sr     = ev_susp_ended ? susp_sr : poll_sr;

  idn_seq_die_flow #(
      .CFG      (CFG),
      .nand_op_t(nand_op_t)
  ) u_flow (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_i            (regs_i),
      .main_op_i         (main_op),
      .main_valid_i      (main_valid),
      .next_op_i         (next_op),
      .next_valid_i      (next_valid),
      .prior_op_i        (prior_op),
      .prior_valid_i     (prior_valid),
      .cur_kind_i        (cur_kind),
      .use_retry_i       (use_retry),
      .done_pend_i       (done_pend),
      .done_sel_i        (done_sel),
      .done_fire_i       (done_valid_o && done_ready_i),
      .poll_ready_i      (poll_ready),
      .poll_timeout_i    (poll_timeout),
      .poll_can_leave_i  (poll_can_leave),
      .poll_can_abandon_i(poll_can_abandon),
      .poll_ardy_i       (poll_sr[SR_ARDY]),
      .poll_start_o      (poll_start),
      .poll_load_o       (poll_load),
      .poll_bp_o         (poll_bp),
      .poll_need_sr_o    (poll_need_sr),
      .poll_leave_o      (poll_leave),
      .poll_flush_o      (poll_flush),
      .ph_done_i         (ph_done),
      .ph_idle_i         (ph_idle),
      .ph_start_o        (ph_start),
      .ph_job_o          (ph_job),
      .ph_sc_idx_o       (ph_sc_idx),
      .ph_cache_o        (ph_cache),
      .ft_default_o      (ft_default),
      .alloc_done_i      (alloc_done),
      .rd_all_i          (rd_all),
      .free_pend_i       (free_pend),
      .pg_start_o        (pg_start),
      .rd_src_o          (rd_src),
      .suspend_now_i     (suspend_now),
      .susp_done_i       (susp_done),
      .susp_suspended_i  (susp_suspended),
      .susp_rdy_i        (susp_ended),
      .din_drop_i        (din_drop),
      .pst_again_i       (pst_again),
      .pe_wait_o         (pe_wait),
      .susp_ended_o      (ev_susp_ended),
      .susp_late_o       (ev_susp_late),
      .state_o           (state),
      .cur_pre_o         (cur_pre),
      .cur_prior_o       (cur_prior),
      .bp_o              (bp_stat),
      .ev_ready_o        (ev_ready),
      .ev_rst_fail_o     (ev_rst_fail),
      .ev_end_o          (ev_end),
      .ev_end_tmo_o      (ev_end_tmo),
      .ev_flush_chain_o  (ev_flush_chain),
      .ev_flush_resume_o (ev_flush_resume),
      .ev_buf_ecc_o      (ev_buf_ecc),
      .promote_o         (chain_promote),
      .pg_late_o         (pg_late),
      .pg_wait_o         (pg_wait),
      .pg_cont_o         (pg_cont),
      .prog_pend_i       (prog_pend_i),
      .ph_cf_i           (ph_cf),
      .ph_cf_cache_i     (ph_cf_cache),
      .do_end_o          (do_end),
      .free_end_o        (free_end),
      .main_cont_o       (main_cont),
      .ev_release_o      (ev_release),
      .ev_resume_o       (ev_resume),
      .ev_pre_release_o  (ev_pre_release),
      .ev_prior_release_o(ev_prior_release),
      .done_last_o       (done_last),
      .tmo_o             (tmo_o),
      .chan_flush_i      (chan_flush_i),
      .evt_timeout_i     (evt_timeout_i),
      .online_i          (online_i),
      .offline_o         (offline_o),
      .ev_offline_o      (ev_offline),
      .off_rel_o         (off_rel)
  );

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
      .cur_pre_i(cur_pre && !ev_susp_ended && !ev_susp_late),
      .cur_prior_i(cur_prior),
      .ev_rst_fail_i(ev_rst_fail),
      .ev_offline_i(ev_offline),
      .ev_end_i(ev_end),
      .ev_end_tmo_i(ev_end_tmo),
      .ev_flush_main_i(ev_flush_chain),
      .ev_flush_resume_i(ev_flush_resume),
      .ev_ready_i(ev_ready),
      .bp_i(bp_stat),
      .promote_i(chain_promote),
      .ev_buf_ecc_i(ev_buf_ecc),
      .op_start_i((state == ST_START) || (state == ST_OFFLINE)),
      .do_end_i(do_end),
      .free_end_i(free_end),
      .main_cont_i(main_cont),
      .done_fire_i((state == ST_DONE) && done_valid_o && done_ready_i),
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
      .prior_pf_valid_o(prior_pf_valid),
      .pst_again_o(pst_again)
  );

  // Register fields and op flags this context does not use (preempt is decided by the
  // intake slot; a preempting read never chains).
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, din_ecc, cur_op.preempt, cur_op.cache_next, main_op.preempt,
                           pre_op.preempt, pre_op.cache_next, next_op, prior_op, bp_stat};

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
  assert property (@(posedge clk_i) susp_bus_req |-> (state == ST_SUSP));
`endif

endmodule
