// idn_frontend: the front end of Idaho-NFC. Fetches descriptors from the four submission
// rings (idn_fe_fetch, with idn_fe_desc_err reporting failed fetches), validates and
// dispatches them (idn_fe_ctrl, with idn_fe_prog issuing program data), tracks every
// command in the tag table (idn_fe_tagtab, updated by idn_fe_flow with the decisions of
// idn_recovery), queues scheduler commands per die (idn_fe_schedq) in block order from
// acceptance (idn_fe_order) and writes completions with a phase bit (idn_fe_cpl).
// Here: the routing of the shared ports. DMA read jobs (descriptor fetch, program data)
// and DMA write jobs (read data, completions) are merged by round-robin arbiters, each
// followed by a register slice so the payload holds while valid. Descriptor responses and
// completion-write responses are always accepted; data responses, codec results and NAND
// completions enter the tag table through their own queues. Command-memory corrections are
// counted out on ctrl_ecc_fix_o; aborts of tags not yet free are late (idn_fe_late).
// Latency: a descriptor response to its scheduler command takes about thirteen cycles.
// Handshakes: valid/ready as in doc/interfaces.rst (an abort is held until the scheduler
// takes it); the fault reports are one-cycle events or levels, alloc_req_o a level.
`include "idn_typedef.svh"
`include "idn_fe_typedef.svh"

module idn_frontend #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type dma_rd_req_t = logic,
    parameter type dma_rd_rsp_t = logic,
    parameter type dma_wr_req_t = logic,
    parameter type dma_wr_rsp_t = logic,
    parameter type sched_cmd_t = logic,
    parameter type nand_done_t = logic,
    parameter type codec_job_t = logic,
    parameter type codec_rsp_t = logic,
    localparam int unsigned TAG_W = idn_cfg_pkg::tag_bits(CFG),
    localparam int unsigned FRAME_W = idn_cfg_pkg::frame_bits(CFG)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t                                       regs_i,
    input  idn_enc_pkg::idn_reg_cmd_t                                    reg_cmd_i,
    output idn_enc_pkg::idn_fe_status_t                                  status_o,
    // DMA read jobs (descriptor fetch, program data) and their responses
    output logic                                                         dma_rd_req_valid_o,
    input  logic                                                         dma_rd_req_ready_i,
    output dma_rd_req_t                                                  dma_rd_req_o,
    input  logic                                                         dma_rd_rsp_valid_i,
    output logic                                                         dma_rd_rsp_ready_o,
    input  dma_rd_rsp_t                                                  dma_rd_rsp_i,
    // DMA write jobs (read data, completions) and their responses
    output logic                                                         dma_wr_req_valid_o,
    input  logic                                                         dma_wr_req_ready_i,
    output dma_wr_req_t                                                  dma_wr_req_o,
    input  logic                                                         dma_wr_rsp_valid_i,
    output logic                                                         dma_wr_rsp_ready_o,
    input  dma_wr_rsp_t                                                  dma_wr_rsp_i,
    // DMA completion-write responses (always accepted)
    input  logic                                                         dma_cpl_rsp_valid_i,
    output logic                                                         dma_cpl_rsp_ready_o,
    input  dma_wr_rsp_t                                                  dma_cpl_rsp_i,
    // Die scheduler commands and abort by tag
    output logic                                                         sched_cmd_valid_o,
    input  logic                                                         sched_cmd_ready_i,
    output sched_cmd_t                                                   sched_cmd_o,
    output logic                                                         sched_abort_valid_o,
    input  logic                                                         sched_abort_ready_i,
    output logic                        [                     TAG_W-1:0] sched_abort_tag_o,
    // NAND completions from the die scheduler
    input  logic                                                         nand_done_valid_i,
    output logic                                                         nand_done_ready_o,
    input  nand_done_t                                                   nand_done_i,
    // Codec encode jobs and results
    output logic                                                         enc_job_valid_o,
    input  logic                                                         enc_job_ready_i,
    output codec_job_t                                                   enc_job_o,
    input  logic                                                         codec_rsp_valid_i,
    output logic                                                         codec_rsp_ready_o,
    input  codec_rsp_t                                                   codec_rsp_i,
    // Buffer frames: allocation (programs, one frame of die alloc_die_o, taken only while
    // prog_credit_i shows the die's credit) and release (reads)
    output logic                                                         alloc_req_o,
    output logic                        [idn_cfg_pkg::die_bits(CFG)-1:0] alloc_die_o,
    input  logic                        [idn_cfg_pkg::num_dies(CFG)-1:0] prog_credit_i,
    input  logic                                                         alloc_gnt_i,
    input  logic                        [                   FRAME_W-1:0] alloc_frame_i,
    output logic                                                         free_valid_o,
    input  logic                                                         free_ready_i,
    output logic                        [                   FRAME_W-1:0] free_frame_o,
    // Fault reports for the register file; reissue_o: a read issued again after a channel
    // reset cut it (one-cycle pulse per channel)
    output logic                                                         abort_miss_o,
    output logic                        [          CFG.num_channels-1:0] reissue_o,
    output logic                                                         cpl_frozen_o,
    output logic                        [idn_cfg_pkg::RING_IDX_BITS-1:0] cpl_err_slot_o,
    output logic                                                         desc_err_valid_o,
    output logic                        [                           1:0] desc_err_ring_o,
    output logic                        [idn_cfg_pkg::RING_IDX_BITS-1:0] desc_err_index_o,
    output logic                                                         abort_late_o,
    output logic                                                         ctrl_ecc_fix_o,
    output logic                        [                           7:0] desc_drop_o,
    // Per global die: a program accepted and not yet handed to the die scheduler (a level)
    output logic                        [idn_cfg_pkg::num_dies(CFG)-1:0] prog_pend_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned NT = CFG.num_tags;
  localparam int unsigned NSRC = NUM_SRC;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_frontend: invalid configuration");
  end
  if ($bits(dma_rd_req_t) <= 1) begin : gen_rd_req_check
    $error("idn_frontend: dma_rd_req_t not overridden");
  end
  if ($bits(dma_rd_rsp_t) <= 1) begin : gen_rd_rsp_check
    $error("idn_frontend: dma_rd_rsp_t not overridden");
  end
  if ($bits(dma_wr_req_t) <= 1) begin : gen_wr_req_check
    $error("idn_frontend: dma_wr_req_t not overridden");
  end
  if ($bits(dma_wr_rsp_t) <= 1) begin : gen_wr_rsp_check
    $error("idn_frontend: dma_wr_rsp_t not overridden");
  end
  if ($bits(sched_cmd_t) <= 1) begin : gen_sched_check
    $error("idn_frontend: sched_cmd_t not overridden");
  end
  if ($bits(nand_done_t) <= 1) begin : gen_done_check
    $error("idn_frontend: nand_done_t not overridden");
  end
  if ($bits(codec_job_t) <= 1) begin : gen_job_check
    $error("idn_frontend: codec_job_t not overridden");
  end
  if ($bits(codec_rsp_t) <= 1) begin : gen_rsp_check
    $error("idn_frontend: codec_rsp_t not overridden");
  end

  `IDN_FE_TYPEDEF(CFG)

  // Fetch
  logic                                         fetch_req_valid;
  logic                                         fetch_req_ready;
  dma_rd_req_t                                  fetch_req;
  logic                                         stage_valid;
  logic                                         stage_ready;
  fe_stage_t                                    stage;
  logic                                         fetch_err;
  logic                                         fetch_idle;
  logic                                         stage_hdr_err;
  logic                                         stage_seg_err;
  logic        [                           2:0] fetch_drop_cnt;
  logic        [                           1:0] fetch_fix_cnt;

  // Control
  logic                                         accept;
  logic        [                     TAG_W-1:0] accept_tag;
  fe_static_t                                   accept_static;
  logic                                         bad_cpl_valid;
  logic                                         bad_cpl_ready;
  cpl_t                                         bad_cpl;
  logic                                         h2b_valid;
  logic                                         h2b_ready;
  dma_rd_req_t                                  h2b_req;
  logic                                         ctrl_idle;
  logic                                         bad_cpl_queued;
  logic        [                     TAG_W-1:0] bad_cpl_queued_tag;
  logic                                         ecc_drop;
  logic        [                           1:0] ecc_drop_ring;
  logic        [idn_cfg_pkg::RING_IDX_BITS-1:0] ecc_drop_index;
  logic                                         init_evt_valid;
  logic                                         init_evt_ready;
  fe_evt_t                                      init_evt;
  logic                                         pjob_valid;
  logic        [                     TAG_W-1:0] pjob_tag;
  logic        [idn_cfg_pkg::die_bits(CFG)-1:0] pjob_die;
  logic                                         pjob_room;
  logic                                         pst_rd_req;
  logic        [                     TAG_W-1:0] pst_rd_tag;
  logic                                         issued_evt_valid;
  logic                                         issued_evt_ready;
  fe_evt_t                                      issued_evt;
  logic                                         prog_idle;

  // Tag table
  logic        [                      NSRC-1:0] src_valid;
  logic        [                      NSRC-1:0] src_ready;
  fe_evt_t                                      src_evt            [NSRC];
  logic        [             NUM_EVT_KINDS-1:0] room;
  logic                                         upd_valid;
  fe_evt_t                                      upd_evt;
  fe_static_t                                   upd_static;
  fe_prog_t                                     upd_prog_rd;
  fe_prog_t                                     upd_prog_wr;
  logic                                         upd_busy;
  logic                                         upd_abort;
  logic                                         upd_release;
  logic                                         upd_axi_err;
  logic        [                        NT-1:0] busy;
  logic        [                        NT-1:0] stop;
  logic        [                        NT-1:0] tt_stop;
  logic        [                        NT-1:0] ecc_stop;
  logic                                         abort_valid;
  logic        [                     TAG_W-1:0] abort_tag;
  logic                                         upd_ecc;
  logic                                         upd_lost;
  logic                                         st_rd_err;
  logic        [                           2:0] tt_fix_cnt;
  logic                                         tt_ecc_err;
  logic                                         abort_miss;
  logic        [                        NT-1:0] abort_pend;
  logic                                         abort_apply;

  // Scheduler commands into the per-die lists, and the commands dropped there
  logic                                         sq_push_valid;
  sched_cmd_t                                   sq_push;
  logic                                         sq_drop;
  logic                                         sq_drop_ready;
  logic        [                     TAG_W-1:0] sq_drop_tag;
  logic                                         sq_idle;
  logic                                         sq_link_valid;
  logic        [                     TAG_W-1:0] sq_link_tag;
  logic        [idn_cfg_pkg::die_bits(CFG)-1:0] sq_link_die;
  logic                                         ord_idle;
  logic        [idn_cfg_pkg::num_dies(CFG)-1:0] rst_pend;
  logic                                         sq_fix;
  logic                                         sq_ecc_err;
  logic        [                     TAG_W-1:0] sq_ecc_err_tag;

  // Flow
  logic                                         b2h_valid;
  logic                                         b2h_ready;
  dma_wr_req_t                                  b2h_req;
  logic                                         flow_cpl_valid;
  logic                                         flow_cpl_ready;
  cpl_t                                         flow_cpl;
  logic        [                          15:0] corrected_bits;
  logic                                         flow_idle;

  // Completion writer
  logic                                         cpl_in_valid;
  logic                                         cpl_in_ready;
  cpl_t                                         cpl_in;
  cpl_t                                         cpl_take;
  logic                                         cpl_take_late;
  logic                                         cpl_wr_valid;
  logic                                         cpl_wr_ready;
  dma_wr_req_t                                  cpl_wr;
  logic        [idn_cfg_pkg::RING_IDX_BITS-1:0] cpl_tail;
  logic                                         cpl_written;
  logic                                         cpl_err;
  logic                                         cpl_idle;
  logic                                         cpl_frozen;
  logic        [idn_cfg_pkg::RING_IDX_BITS-1:0] cpl_err_slot;

  // Completion merge
  logic                                         cpl_arb_idx;

  // Response routing
  logic                                         rd_rsp_is_desc;

  // Fail-stop: a command's record was lost (its tag is held until reset)
  logic                                         fatal_q;
  logic                                         fatal_set_q;

  // ---------------------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------------------
  assign rd_rsp_is_desc = (dma_rd_rsp_i.kind == DMA_DESC_RD);

  idn_fe_fetch #(
      .CFG         (CFG),
      .dma_rd_req_t(dma_rd_req_t),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .fe_stage_t  (fe_stage_t)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (regs_i),
      .reg_cmd_i      (reg_cmd_i),
      .req_valid_o    (fetch_req_valid),
      .req_ready_i    (fetch_req_ready),
      .req_o          (fetch_req),
      .rsp_valid_i    (dma_rd_rsp_valid_i && rd_rsp_is_desc),
      .rsp_i          (dma_rd_rsp_i),
      .stage_valid_o  (stage_valid),
      .stage_ready_i  (stage_ready),
      .stage_o        (stage),
      .stage_hdr_err_o(stage_hdr_err),
      .stage_seg_err_o(stage_seg_err),
      .ring_head_o    (status_o.ring_head),
      .err_desc_o     (fetch_err),
      .drop_cnt_o     (fetch_drop_cnt),
      .fix_cnt_o      (fetch_fix_cnt),
      .idle_o         (fetch_idle)
  );

  // Ring and index of a descriptor whose fetch failed (its tag is not known).
  idn_fe_desc_err #(
      .CFG         (CFG),
      .dma_rd_req_t(dma_rd_req_t),
      .dma_rd_rsp_t(dma_rd_rsp_t)
  ) u_desc_err (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .regs_i          (regs_i),
      .req_fire_i      (fetch_req_valid && fetch_req_ready),
      .req_i           (fetch_req),
      .rsp_fire_i      (dma_rd_rsp_valid_i && rd_rsp_is_desc),
      .rsp_i           (dma_rd_rsp_i),
      .ecc_drop_i      (ecc_drop),
      .ecc_drop_ring_i (ecc_drop_ring),
      .ecc_drop_index_i(ecc_drop_index),
      .err_valid_o     (desc_err_valid_o),
      .err_ring_o      (desc_err_ring_o),
      .err_index_o     (desc_err_index_o)
  );

  // ---------------------------------------------------------------------------------------
  // Validation and dispatch
  // ---------------------------------------------------------------------------------------
  idn_fe_ctrl #(
      .CFG        (CFG),
      .fe_stage_t (fe_stage_t),
      .fe_evt_t   (fe_evt_t),
      .fe_static_t(fe_static_t)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stage_valid_i   (stage_valid),
      .stage_ready_o   (stage_ready),
      .stage_i         (stage),
      .stage_hdr_err_i (stage_hdr_err),
      .stage_seg_err_i (stage_seg_err),
      .halt_i          (fatal_q),
      .busy_i          (busy),
      .abort_pend_i    (abort_pend),
      .rst_pend_i      (rst_pend),
      .abort_apply_o   (abort_apply),
      .accept_o        (accept),
      .accept_tag_o    (accept_tag),
      .accept_static_o (accept_static),
      .evt_valid_o     (init_evt_valid),
      .evt_ready_i     (init_evt_ready),
      .evt_o           (init_evt),
      .cpl_valid_o     (bad_cpl_valid),
      .cpl_ready_i     (bad_cpl_ready),
      .cpl_o           (bad_cpl),
      .cpl_queued_o    (bad_cpl_queued),
      .cpl_queued_tag_o(bad_cpl_queued_tag),
      .drop_o          (ecc_drop),
      .drop_ring_o     (ecc_drop_ring),
      .drop_index_o    (ecc_drop_index),
      .prog_valid_o    (pjob_valid),
      .prog_tag_o      (pjob_tag),
      .prog_die_o      (pjob_die),
      .prog_room_i     (pjob_room),
      .idle_o          (ctrl_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Program data issue: parked programs, frame allocation, host-to-buffer jobs
  // ---------------------------------------------------------------------------------------
  idn_fe_prog #(
      .CFG         (CFG),
      .dma_rd_req_t(dma_rd_req_t),
      .fe_evt_t    (fe_evt_t),
      .fe_static_t (fe_static_t)
  ) u_prog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (pjob_valid),
      .push_tag_i   (pjob_tag),
      .push_die_i   (pjob_die),
      .push_room_o  (pjob_room),
      .stop_i       (stop),
      .st_rd_req_o  (pst_rd_req),
      .st_rd_tag_o  (pst_rd_tag),
      .st_rd_data_i (upd_static),
      .st_rd_err_i  (st_rd_err),
      .evt_valid_o  (issued_evt_valid),
      .evt_ready_i  (issued_evt_ready),
      .evt_o        (issued_evt),
      .h2b_valid_o  (h2b_valid),
      .h2b_ready_i  (h2b_ready),
      .h2b_o        (h2b_req),
      .alloc_req_o  (alloc_req_o),
      .alloc_die_o  (alloc_die_o),
      .credit_i     (prog_credit_i),
      .alloc_gnt_i  (alloc_gnt_i),
      .alloc_frame_i(alloc_frame_i),
      .idle_o       (prog_idle)
  );

  // Events into the tag table, one source queue each.
  idn_fe_evtsrc #(
      .CFG         (CFG),
      .fe_evt_t    (fe_evt_t),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .dma_wr_rsp_t(dma_wr_rsp_t),
      .nand_done_t (nand_done_t),
      .codec_rsp_t (codec_rsp_t)
  ) u_evtsrc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_evt_valid_i(init_evt_valid),
      .init_evt_ready_o(init_evt_ready),
      .init_evt_i(init_evt),
      .issued_evt_valid_i(issued_evt_valid),
      .issued_evt_ready_o(issued_evt_ready),
      .issued_evt_i(issued_evt),
      .codec_rsp_valid_i(codec_rsp_valid_i),
      .codec_rsp_ready_o(codec_rsp_ready_o),
      .codec_rsp_i(codec_rsp_i),
      .dma_rd_rsp_valid_i(dma_rd_rsp_valid_i),
      .dma_rd_rsp_ready_o(dma_rd_rsp_ready_o),
      .dma_rd_rsp_i(dma_rd_rsp_i),
      .rd_rsp_is_desc_i(rd_rsp_is_desc),
      .dma_wr_rsp_valid_i(dma_wr_rsp_valid_i),
      .dma_wr_rsp_ready_o(dma_wr_rsp_ready_o),
      .dma_wr_rsp_i(dma_wr_rsp_i),
      .dma_cpl_rsp_ready_o(dma_cpl_rsp_ready_o),
      .nand_done_valid_i(nand_done_valid_i),
      .nand_done_ready_o(nand_done_ready_o),
      .nand_done_i(nand_done_i),
      .sq_drop_i(sq_drop),
      .sq_drop_ready_o(sq_drop_ready),
      .sq_drop_tag_i(sq_drop_tag),
      .src_valid_o(src_valid),
      .src_ready_i(src_ready),
      .src_evt_o(src_evt)
  );

  // Abort by tag: registered, checked for late aborts, then to the tag table and to the
  // scheduler abort queue.
  idn_fe_abort #(
      .CFG(CFG)
  ) u_abort (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_i         (regs_i),
      .abort_req_i    (reg_cmd_i.abort_req),
      .abort_req_tag_i(reg_cmd_i.abort_tag),
      .cpl_tail_i     (cpl_tail),
      .busy_i         (busy),
      .accept_i       (accept),
      .accept_tag_i   (accept_tag),
      .flow_cpl_i     (upd_valid && upd_release),
      .flow_cpl_tag_i (upd_evt.tag),
      .bad_cpl_i      (bad_cpl_queued),
      .bad_cpl_tag_i  (bad_cpl_queued_tag),
      .take_i         (cpl_in_valid && cpl_in_ready && (32'(cpl_in.tag) < NT)),
      .take_tag_i     (TAG_W'(cpl_in.tag)),
      .take_late_o    (cpl_take_late),
      .abort_o        (abort_valid),
      .abort_tag_o    (abort_tag),
      .abort_miss_i   (abort_miss),
      .sched_valid_o  (sched_abort_valid_o),
      .sched_ready_i  (sched_abort_ready_i),
      .sched_tag_o    (sched_abort_tag_o),
      .abort_miss_o   (abort_miss_o),
      .abort_late_o   (abort_late_o)
  );

  // The completion fields (ring, descriptor index) are the low bits of fe_static_t: the
  // tag table keeps them in a second copy.
  localparam int unsigned CPL_FIELDS_W = 2 + idn_cfg_pkg::RING_IDX_BITS;
  function automatic fe_static_t cpl_fields_probe();
    cpl_fields_probe            = '0;
    cpl_fields_probe.ring       = '1;
    cpl_fields_probe.desc_index = '1;
  endfunction
  localparam fe_static_t CPL_FIELDS_PROBE = cpl_fields_probe();

  localparam int unsigned ST_BITS = $bits(fe_static_t);
  localparam logic [ST_BITS-1:0] CPL_FIELDS_MASK = ST_BITS'((1 << CPL_FIELDS_W) - 1);

  if (ST_BITS'(CPL_FIELDS_PROBE) != CPL_FIELDS_MASK) begin : gen_cpl_fields_check
    $error("idn_frontend: ring and desc_index must be the low bits of fe_static_t");
  end

  idn_fe_tagtab #(
      .CFG        (CFG),
      .fe_evt_t   (fe_evt_t),
      .fe_static_t(fe_static_t),
      .fe_prog_t  (fe_prog_t),
      .CPL_W      (CPL_FIELDS_W)
  ) u_tagtab (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .src_valid_i    (src_valid),
      .src_ready_o    (src_ready),
      .src_evt_i      (src_evt),
      .room_i         (room),
      .accept_i       (accept),
      .accept_tag_i   (accept_tag),
      .accept_static_i(accept_static),
      .st_rd_req_i    (pst_rd_req),
      .st_rd_tag_i    (pst_rd_tag),
      .abort_i        (abort_valid),
      .abort_tag_i    (abort_tag),
      .abort_apply_i  (abort_apply),
      .ecc_set_i      (sq_ecc_err),
      .ecc_set_tag_i  (sq_ecc_err_tag),
      .upd_valid_o    (upd_valid),
      .upd_evt_o      (upd_evt),
      .upd_static_o   (upd_static),
      .upd_prog_o     (upd_prog_rd),
      .upd_busy_o     (upd_busy),
      .upd_abort_o    (upd_abort),
      .upd_ecc_o      (upd_ecc),
      .upd_lost_o     (upd_lost),
      .upd_prog_i     (upd_prog_wr),
      .upd_release_i  (upd_release),
      .upd_axi_err_i  (upd_axi_err),
      .busy_o         (busy),
      .stop_o         (tt_stop),
      .abort_pend_o   (abort_pend),
      .ecc_stop_o     (ecc_stop),
      .abort_miss_o   (abort_miss),
      .st_rd_err_o    (st_rd_err),
      .fix_cnt_o      (tt_fix_cnt),
      .ecc_err_o      (tt_ecc_err)
  );

  // A command stops (no further data job, nothing more to the die) on an abort, an AXI
  // error or an uncorrectable word of its record in a command memory.
  assign stop = tt_stop | ecc_stop;

  // ---------------------------------------------------------------------------------------
  // Per-command flows and action queues
  // ---------------------------------------------------------------------------------------
  idn_fe_flow #(
      .CFG         (CFG),
      .sched_cmd_t (sched_cmd_t),
      .dma_wr_req_t(dma_wr_req_t),
      .codec_job_t (codec_job_t),
      .fe_evt_t    (fe_evt_t),
      .fe_static_t (fe_static_t),
      .fe_prog_t   (fe_prog_t)
  ) u_flow (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .regs_i          (regs_i),
      .upd_valid_i     (upd_valid),
      .upd_evt_i       (upd_evt),
      .upd_static_i    (upd_static),
      .upd_prog_i      (upd_prog_rd),
      .upd_busy_i      (upd_busy),
      .upd_abort_i     (upd_abort),
      .upd_ecc_i       (upd_ecc),
      .upd_lost_i      (upd_lost),
      .upd_prog_o      (upd_prog_wr),
      .upd_release_o   (upd_release),
      .upd_axi_err_o   (upd_axi_err),
      .room_o          (room),
      .sched_valid_o   (sq_push_valid),
      .sched_o         (sq_push),
      .b2h_valid_o     (b2h_valid),
      .b2h_ready_i     (b2h_ready),
      .b2h_o           (b2h_req),
      .enc_valid_o     (enc_job_valid_o),
      .enc_ready_i     (enc_job_ready_i),
      .enc_o           (enc_job_o),
      .free_valid_o    (free_valid_o),
      .free_ready_i    (free_ready_i),
      .free_frame_o    (free_frame_o),
      .cpl_valid_o     (flow_cpl_valid),
      .cpl_ready_i     (flow_cpl_ready),
      .cpl_o           (flow_cpl),
      .corrected_bits_o(corrected_bits),
      .reissue_o       (reissue_o),
      .idle_o          (flow_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Scheduler commands: one list per die, so a die with a full scheduler queue holds only
  // its own commands. A command whose tag is stopped (aborted, or its tag hit an AXI
  // error) when it is picked is dropped there and never reaches the scheduler; its
  // NST_ABORTED event enters the NAND-completion source queue (ahead of the scheduler's
  // completions), so it ends like a command the scheduler dropped from a die queue. A
  // command already in the output register is sent; the scheduler's own abort search
  // covers it. A die's credit returns with each NAND completion of that die.
  // ---------------------------------------------------------------------------------------

  // Block order from acceptance: a read, program or erase is linked into its die's list
  // only after every older accepted command of its die and block (a program waiting for
  // its data holds back the younger commands of its block, and only those).
  idn_fe_order #(
      .CFG(CFG)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .acc_valid_i (accept),
      .acc_tag_i   (accept_tag),
      .acc_die_i   (accept_static.die),
      .acc_block_i (accept_static.block),
      .acc_track_i (accept_static.op != NOP_RESET),
      .acc_read_i  (accept_static.op == NOP_READ),
      .push_valid_i(sq_push_valid),
      .push_tag_i  (sq_push.tag),
      .push_die_i  (sq_push.die),
      .rel_valid_i (upd_valid && upd_release),
      .rel_tag_i   (upd_evt.tag),
      .stop_i      (stop),
      .link_valid_o(sq_link_valid),
      .link_tag_o  (sq_link_tag),
      .link_die_o  (sq_link_die),
      .rst_pend_o  (rst_pend),
      .idle_o      (ord_idle)
  );

  idn_fe_schedq #(
      .CFG        (CFG),
      .sched_cmd_t(sched_cmd_t)
  ) u_schedq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (sq_push_valid),
      .push_i       (sq_push),
      .link_valid_i (sq_link_valid),
      .link_tag_i   (sq_link_tag),
      .link_die_i   (sq_link_die),
      .stop_i       (stop),
      .out_valid_o  (sched_cmd_valid_o),
      .out_ready_i  (sched_cmd_ready_i),
      .out_o        (sched_cmd_o),
      .drop_valid_o (sq_drop),
      .drop_ready_i (sq_drop_ready),
      .drop_tag_o   (sq_drop_tag),
      .fix_o        (sq_fix),
      .ecc_err_o    (sq_ecc_err),
      .ecc_err_tag_o(sq_ecc_err_tag),
      .done_valid_i (nand_done_valid_i && nand_done_ready_o),
      .done_die_i   (nand_done_i.die),
      .idle_o       (sq_idle)
  );

  // Program-pending hint per die, for the sequencer's cache-program confirm wait: from a
  // program's acceptance until its scheduler command is taken or dropped, or its tag is
  // released without one.
  idn_fe_ppend #(
      .CFG(CFG)
  ) u_ppend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .acc_valid_i (accept && (accept_static.op == NOP_PROGRAM)),
      .acc_tag_i   (accept_tag),
      .acc_die_i   (accept_static.die),
      .sent_valid_i(sched_cmd_valid_o && sched_cmd_ready_i),
      .sent_tag_i  (sched_cmd_o.tag),
      .drop_valid_i(sq_drop && sq_drop_ready),
      .drop_tag_i  (sq_drop_tag),
      .rel_valid_i (upd_valid && upd_release),
      .rel_tag_i   (upd_evt.tag),
      .pend_o      (prog_pend_o)
  );

  // ---------------------------------------------------------------------------------------
  // Completions: failed descriptors and finished commands into the writer
  // ---------------------------------------------------------------------------------------
  logic [1:0] cpl_src_valid;
  logic [1:0] cpl_src_ready;
  cpl_t       cpl_src       [2];

  assign cpl_src_valid  = {flow_cpl_valid, bad_cpl_valid};
  assign cpl_src[0]     = bad_cpl;
  assign cpl_src[1]     = flow_cpl;
  assign bad_cpl_ready  = cpl_src_ready[0];
  assign flow_cpl_ready = cpl_src_ready[1];

  idn_stream_arb #(
      .T(cpl_t),
      .N(2)
  ) u_cpl_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_src_valid),
      .in_ready_o (cpl_src_ready),
      .in_data_i  (cpl_src),
      .out_valid_o(cpl_in_valid),
      .out_ready_i(cpl_in_ready),
      .out_data_o (cpl_in),
      .out_idx_o  (cpl_arb_idx)
  );

  // A completion taken while a late abort of its tag is recorded carries abort_late.
  always_comb begin : proc_cpl_take
    cpl_take            = cpl_in;
    cpl_take.abort_late = cpl_in.abort_late || cpl_take_late;
  end

  idn_fe_cpl #(
      .CFG         (CFG),
      .dma_wr_req_t(dma_wr_req_t),
      .dma_wr_rsp_t(dma_wr_rsp_t)
  ) u_cpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .regs_i       (regs_i),
      .in_valid_i   (cpl_in_valid),
      .in_ready_o   (cpl_in_ready),
      .in_i         (cpl_take),
      .wr_valid_o   (cpl_wr_valid),
      .wr_ready_i   (cpl_wr_ready),
      .wr_o         (cpl_wr),
      .rsp_valid_i  (dma_cpl_rsp_valid_i),
      .rsp_i        (dma_cpl_rsp_i),
      .cpl_tail_o   (cpl_tail),
      .cpl_written_o(cpl_written),
      .err_cpl_o    (cpl_err),
      .frozen_o     (cpl_frozen),
      .err_slot_o   (cpl_err_slot),
      .idle_o       (cpl_idle)
  );

  // ---------------------------------------------------------------------------------------
  // DMA job merging
  // ---------------------------------------------------------------------------------------
  logic [1:0] rd_src_valid;
  logic [1:0] rd_src_ready;
  dma_rd_req_t rd_src[2];
  logic [1:0] wr_src_valid;
  logic [1:0] wr_src_ready;
  dma_wr_req_t wr_src[2];

  // Fail-stop: no descriptor fetch job is issued (the fetch holds its job register).
  assign rd_src_valid    = {h2b_valid, fetch_req_valid && !fatal_q};
  assign rd_src[0]       = fetch_req;
  assign rd_src[1]       = h2b_req;
  assign fetch_req_ready = rd_src_ready[0] && !fatal_q;
  assign h2b_ready       = rd_src_ready[1];

  idn_fe_merge #(
      .T(dma_rd_req_t)
  ) u_rd_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_src_valid),
      .in_ready_o (rd_src_ready),
      .in_data_i  (rd_src),
      .out_valid_o(dma_rd_req_valid_o),
      .out_ready_i(dma_rd_req_ready_i),
      .out_data_o (dma_rd_req_o)
  );

  assign wr_src_valid = {cpl_wr_valid, b2h_valid};
  assign wr_src[0]    = b2h_req;
  assign wr_src[1]    = cpl_wr;
  assign b2h_ready    = wr_src_ready[0];
  assign cpl_wr_ready = wr_src_ready[1];

  idn_fe_merge #(
      .T(dma_wr_req_t)
  ) u_wr_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_src_valid),
      .in_ready_o (wr_src_ready),
      .in_data_i  (wr_src),
      .out_valid_o(dma_wr_req_valid_o),
      .out_ready_i(dma_wr_req_ready_i),
      .out_data_o (dma_wr_req_o)
  );

  // ---------------------------------------------------------------------------------------
  // Status and fault reports
  // ---------------------------------------------------------------------------------------
  assign cpl_frozen_o   = cpl_frozen;
  assign cpl_err_slot_o = cpl_err_slot;

  // Descriptors dropped in this cycle: by failed or cut fetches, and for an untrusted tag.
  assign desc_drop_o    = 8'(fetch_drop_cnt) + 8'(ecc_drop);

  // Corrected command-memory words: up to seven in a cycle (two descriptor words, four
  // tag-table words: each copy corrected or replaced, one payload), counted out on
  // ctrl_ecc_fix_o one per cycle. Corrections are rare; the count saturates at FIX_MAX
  // waiting, so a burst beyond it is undercounted.
  localparam int unsigned FIX_W = 4;
  localparam logic [FIX_W-1:0] FIX_MAX = '1;

  logic [FIX_W-1:0] fix_pend_q;
  logic [FIX_W-1:0] fix_new;
  logic [  FIX_W:0] fix_sum;

  assign fix_new = FIX_W'(fetch_fix_cnt) + FIX_W'(tt_fix_cnt) + FIX_W'(sq_fix);
  assign fix_sum = (FIX_W + 1)'(fix_pend_q) + (FIX_W + 1)'(fix_new) -
                   (FIX_W + 1)'(fix_pend_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_pend_q <= '0;
    end else begin
      fix_pend_q <= (fix_sum > (FIX_W + 1)'(FIX_MAX)) ? FIX_MAX : FIX_W'(fix_sum);
    end
  end

  assign ctrl_ecc_fix_o = (fix_pend_q != '0);

  // An uncorrectable command-memory word: a descriptor's (at its hand-over), a tag-table
  // word of a command, a scheduler-command payload.
  logic ctrl_ecc_err;
  assign ctrl_ecc_err = (stage_valid && stage_ready && (stage_hdr_err || stage_seg_err)) ||
                        tt_ecc_err || sq_ecc_err;

  // Fail-stop: set by a lost record (upd_lost, with the command's completion queued) and
  // held until reset; ERR_CTRL_FATAL pulses a cycle after each loss.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q     <= 1'b0;
      fatal_set_q <= 1'b0;
    end else begin
      fatal_q     <= fatal_q || upd_lost;
      fatal_set_q <= upd_lost;
    end
  end

  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (busy == '0) && fetch_idle && ctrl_idle && prog_idle && flow_idle && cpl_idle &&
                !dma_rd_req_valid_o && !dma_wr_req_valid_o && sq_idle && ord_idle;
    end
  end

  always_comb begin : proc_status
    status_o.cpl_tail                = cpl_tail;
    status_o.cpl_written             = cpl_written;
    status_o.corrected_bits          = corrected_bits;
    status_o.err_set                 = '0;
    status_o.err_set[ERR_DESC_AXI]   = fetch_err;
    status_o.err_set[ERR_CPL_AXI]    = cpl_err;
    status_o.err_set[ERR_CTRL_ECC]   = ctrl_ecc_err;
    status_o.err_set[ERR_CTRL_FATAL] = fatal_set_q;
    status_o.idle                    = idle_q;
    status_o.fatal                   = fatal_q;
  end

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_rd_req_valid_held :
  assert property (@(posedge clk_i)
    (dma_rd_req_valid_o && !dma_rd_req_ready_i) |=> dma_rd_req_valid_o);
  assert_rd_req_stable :
  assert property (@(posedge clk_i) (dma_rd_req_valid_o && !dma_rd_req_ready_i) |=> $stable(
      dma_rd_req_o
  ));
  assert_wr_req_valid_held :
  assert property (@(posedge clk_i)
    (dma_wr_req_valid_o && !dma_wr_req_ready_i) |=> dma_wr_req_valid_o);
  assert_wr_req_stable :
  assert property (@(posedge clk_i) (dma_wr_req_valid_o && !dma_wr_req_ready_i) |=> $stable(
      dma_wr_req_o
  ));
  assert_sched_cmd_held :
  assert property (@(posedge clk_i)
    (sched_cmd_valid_o && !sched_cmd_ready_i) |=> (sched_cmd_valid_o && $stable(
      sched_cmd_o
  )));
  assert_enc_job_held :
  assert property (@(posedge clk_i)
    (enc_job_valid_o && !enc_job_ready_i) |=> (enc_job_valid_o && $stable(
      enc_job_o
  )));
  assert_free_held :
  assert property (@(posedge clk_i) (free_valid_o && !free_ready_i) |=> (free_valid_o && $stable(
      free_frame_o
  )));
  assert_cpl_merge_from_valid_source :
  assert property (@(posedge clk_i) cpl_in_valid |-> cpl_src_valid[cpl_arb_idx]);
  // Inputs from the other units keep the valid/ready rules.
  assert_nand_done_held :
  assert property (@(posedge clk_i)
    (nand_done_valid_i && !nand_done_ready_o) |=> (nand_done_valid_i && $stable(
      nand_done_i
  )));
  assert_codec_rsp_held :
  assert property (@(posedge clk_i)
    (codec_rsp_valid_i && !codec_rsp_ready_o) |=> (codec_rsp_valid_i && $stable(
      codec_rsp_i
  )));
  assert_dma_rd_rsp_held :
  assert property (@(posedge clk_i)
    (dma_rd_rsp_valid_i && !dma_rd_rsp_ready_o) |=>
    (dma_rd_rsp_valid_i && $stable(
      dma_rd_rsp_i
  )));
  assert_dma_wr_rsp_held :
  assert property (@(posedge clk_i)
    (dma_wr_rsp_valid_i && !dma_wr_rsp_ready_o) |=>
    (dma_wr_rsp_valid_i && $stable(
      dma_wr_rsp_i
  )));
  // A scheduler command, sent or dropped, belongs to a tag in flight: its completion
  // needs the NAND completion of that command.
  assert_sched_cmd_of_busy_tag :
  assert property (@(posedge clk_i) sched_cmd_valid_o |-> busy[sched_cmd_o.tag]);
  assert_dropped_cmd_of_busy_tag :
  assert property (@(posedge clk_i) sq_drop |-> busy[sq_drop_tag]);
  assert_wr_rsp_is_b2h :
  assert property (@(posedge clk_i) dma_wr_rsp_valid_i |-> (dma_wr_rsp_i.kind == DMA_B2H));
  assert_cpl_rsp_is_cpl_wr :
  assert property (@(posedge clk_i) dma_cpl_rsp_valid_i |-> (dma_cpl_rsp_i.kind == DMA_CPL_WR));
  assert_descriptor_responses_accepted :
  assert property (@(posedge clk_i) (dma_rd_rsp_valid_i && rd_rsp_is_desc) |-> dma_rd_rsp_ready_o);
`endif

endmodule
