// idn_fe_flow: the per-command flows, evaluated in stage 1 of the tag table for one event
// per cycle: the tag's next progress and the actions of the event: a scheduler command (to
// idn_fe_schedq, never refused) and one queue per other action (buffer-to-host jobs, encode
// jobs, frame releases, completions: idn_fe_actq, which also gives room_o). Read: each good sector result queues its host copy,
// erased and failed sectors set mask bits; when the NAND completion, every result and every
// copy are in, the frame is released and idn_recovery decides retry, re-issue (of a read a
// channel reset cut; reissue_o pulses for its channel) or completion.
// Program: each host-to-buffer job done queues its encode job; when all are encoded the
// scheduler command leaves; the NAND completion ends it. Erase, reset: the completion ends
// it. A stopped command (abort, AXI error, uncorrectable record: upd_ecc_i) starts no data
// job and completes when its jobs drain; an untrusted record is never retried or re-issued
// and completes ST_CTRL_ECC; a first AXI error that was a time-out gives ST_AXI_TIMEOUT. A
// command whose record is lost (upd_lost_i: progress, or ring and index, uncorrectable in
// both copies) completes ST_CTRL_ECC at once with nothing else; the tag table holds its tag.
// The operation comes from EVT_INIT and the progress, not the static word. Events of a tag
// not in flight are dropped. room_o[kind]: an event of that kind may be taken in stage 0.
// Latency: zero from stage 1 into the queues; queue outputs one cycle later.
// Handshakes: valid/ready on every queue output.
module idn_fe_flow #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   sched_cmd_t  = logic,
    parameter  type                   dma_wr_req_t = logic,
    parameter  type                   codec_job_t  = logic,
    parameter  type                   fe_evt_t     = logic,
    parameter  type                   fe_static_t  = logic,
    parameter  type                   fe_prog_t    = logic,
    localparam int unsigned           FRAME_W      = idn_cfg_pkg::frame_bits(CFG)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Configuration
    input  idn_enc_pkg::idn_regs_t                                 regs_i,
    // Update stage of the tag table
    input  logic                                                   upd_valid_i,
    input  fe_evt_t                                                upd_evt_i,
    input  fe_static_t                                             upd_static_i,
    input  fe_prog_t                                               upd_prog_i,
    input  logic                                                   upd_busy_i,
    input  logic                                                   upd_abort_i,
    input  logic                                                   upd_ecc_i,
    input  logic                                                   upd_lost_i,
    output fe_prog_t                                               upd_prog_o,
    output logic                                                   upd_release_o,
    output logic                                                   upd_axi_err_o,
    output logic                   [idn_fe_pkg::NUM_EVT_KINDS-1:0] room_o,
    // Scheduler commands
    output logic                                                   sched_valid_o,
    output sched_cmd_t                                             sched_o,
    // Buffer-to-host jobs
    output logic                                                   b2h_valid_o,
    input  logic                                                   b2h_ready_i,
    output dma_wr_req_t                                            b2h_o,
    // Encode jobs
    output logic                                                   enc_valid_o,
    input  logic                                                   enc_ready_i,
    output codec_job_t                                             enc_o,
    // Frame releases
    output logic                                                   free_valid_o,
    input  logic                                                   free_ready_i,
    output logic                   [                  FRAME_W-1:0] free_frame_o,
    // Completions
    output logic                                                   cpl_valid_o,
    input  logic                                                   cpl_ready_i,
    output idn_enc_pkg::cpl_t                                      cpl_o,
    // Status
    output logic                   [                         15:0] corrected_bits_o,
    output logic                   [         CFG.num_channels-1:0] reissue_o,
    output logic                                                   idle_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned PS = CFG.page_sectors;
  localparam int unsigned SEC_W = idn_cfg_pkg::sector_bits(CFG);
  localparam int unsigned SGOFF_W = idn_cfg_pkg::sg_off_bits(CFG);
  localparam int unsigned CNT_W = idn_cfg_pkg::clog2_min1(PS + 1);
  localparam int unsigned SEC_GRAN = CFG.sector_bytes / idn_cfg_pkg::GRANULE_BYTES;
  localparam int unsigned SLOT_GRAN = idn_cfg_pkg::slot_bytes(CFG) / idn_cfg_pkg::GRANULE_BYTES;
  localparam int unsigned MASK_BITS = 16;  // completion mask fields
  localparam int unsigned META_BITS = 8 * CFG.meta_bytes;
  localparam int unsigned NUM_CH = CFG.num_channels;
  localparam int unsigned LDIE_W = idn_cfg_pkg::ldie_bits(CFG);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_flow: invalid configuration");
  end
  if ($bits(sched_cmd_t) <= 1) begin : gen_sched_check
    $error("idn_fe_flow: sched_cmd_t not overridden");
  end
  if ($bits(dma_wr_req_t) <= 1) begin : gen_wr_check
    $error("idn_fe_flow: dma_wr_req_t not overridden");
  end
  if ($bits(codec_job_t) <= 1) begin : gen_job_check
    $error("idn_fe_flow: codec_job_t not overridden");
  end
  if ($bits(fe_evt_t) <= 1) begin : gen_evt_check
    $error("idn_fe_flow: fe_evt_t not overridden");
  end
  if ($bits(fe_static_t) <= 1) begin : gen_static_check
    $error("idn_fe_flow: fe_static_t not overridden");
  end
  if ($bits(fe_prog_t) <= 1) begin : gen_prog_check
    $error("idn_fe_flow: fe_prog_t not overridden");
  end
  if (META_BITS != 96) begin : gen_meta_check
    $error("idn_fe_flow: metadata layout needs 12 bytes");
  end

  fe_evt_t                   evt;
  fe_static_t                stat_rd;  // the static fields as read from the tag table
  fe_static_t                cmd_static;  // the same, with the trusted operation
  nand_op_e                  cmd_op;  // the command's operation
  fe_prog_t                  prog_cur;  // its progress before the event
  fe_prog_t                  prog_next;  // its progress written back
  fe_prog_t                  prog_evt;  // its progress after the event alone

  logic        [  SEC_W-1:0] sector;
  logic        [     PS-1:0] sec_bit;
  logic        [  CNT_W-1:0] rank;
  logic        [  CNT_W-1:0] nsec;
  logic                      live;
  logic                      stop;
  logic                      resp_err;
  logic                      is_read;
  logic                      is_prog;
  logic                      data_drained;
  logic        [  CNT_W-1:0] done_got;
  logic                      sec_corr;
  logic                      read_took;

  // Actions of the current event
  logic                      push_b2h;
  logic                      push_enc;
  logic                      push_sched;
  logic                      push_free;
  logic                      push_cpl;
  logic                      sched_retry;
  logic                      sched_reissue;
  logic        [  CNT_W-1:0] reissue_cnt;
  logic        [ NUM_CH-1:0] reissue_q;
  logic                      release_tag;
  logic                      decide;

  // Recovery decisions
  logic                      rec_stop;
  logic                      rec_retry;
  logic        [        4:0] rec_retry_idx;
  logic        [     PS-1:0] rec_retry_mask;
  logic                      rec_reissue;
  logic        [        4:0] rec_reissue_idx;
  logic        [     PS-1:0] rec_reissue_mask;
  logic        [        7:0] rec_status;
  logic        [        7:0] cpl_status;
  logic                      rec_abort_late;
  logic        [        1:0] rec_plane_fail;

  // Queue payloads and levels
  sched_cmd_t                sched_d;
  dma_wr_req_t               b2h_d;
  codec_job_t                enc_d;
  cpl_t                      cpl_d;
  logic        [FRAME_W-1:0] free_d;
  logic        [       15:0] corrected_q;
  logic                      actq_idle;

  assign evt = upd_evt_i;
  assign stat_rd = upd_static_i;
  assign prog_cur = upd_prog_i;

  // The operation decides the flow and the resources the command holds, so it comes from a
  // copy the flow can trust even when the static word is not: EVT_INIT carries it from the
  // control unit (in its code field) and the progress keeps it.
  assign cmd_op = (evt.kind == EVT_INIT) ? nand_op_e'(evt.code[1:0]) : prog_cur.op;

  always_comb begin : proc_cmd_static
    cmd_static    = stat_rd;
    cmd_static.op = cmd_op;
  end

  assign sector = SEC_W'(evt.slot);
  assign sec_bit = PS'(1) << sector;
  assign live = upd_valid_i && (upd_busy_i || (evt.kind == EVT_INIT));
  // Same rule as idn_recovery's stop, on the progress before the event, and a command whose
  // record in a command memory had an uncorrectable error (upd_ecc_i) starts no data job.
  assign stop     = upd_ecc_i || prog_cur.axi_err || (upd_abort_i && !prog_cur.sched_sent) ||
                    (is_read && prog_cur.done_seen && nst_ends_read(
      3'(prog_cur.nst)
  ));
  assign resp_err = (evt.resp == AXI_RESP_SLVERR) || (evt.resp == AXI_RESP_DECERR);
  assign is_read = (cmd_static.op == NOP_READ);
  assign is_prog = (cmd_static.op == NOP_PROGRAM);

  // Sector results of the current attempt seen so far.
  assign done_got = prog_cur.att_cnt - prog_cur.sec_left;

  // A decode result whose corrected bits count (completion totals and STAT_CORR alike): a
  // clean or corrected sector. A failed sector (uncorrectable, CRC error) has no bit
  // corrected, whatever count the codec reports for it.
  assign sec_corr = (evt.kind == EVT_CODEC) && (evt.mode != CODEC_ENC) &&
                    ((sec_status_e'(evt.code) == SEC_CLEAN) ||
                     (sec_status_e'(evt.code) == SEC_CORRECTED));

  // The NAND completion of a read attempt whose array read reached the die
  // (nand_done_t.read_sent), whatever ended the attempt afterwards. An attempt that ended
  // before (a time-out of its retry feature write, a channel reset, a drop from a queue,
  // an offline die) has it clear.
  assign read_took = (evt.kind == EVT_DONE) && evt.read_sent;

  // Sectors of the command: the metadata granules follow their data.
  always_comb begin : proc_nsec
    nsec = '0;
    for (int unsigned s = 0; s < PS; s++) begin
      nsec = nsec + CNT_W'(cmd_static.mask[s]);
    end
  end

  // Rank of the sector in the descriptor mask: its position in the scatter space.
  always_comb begin : proc_rank
    rank = '0;
    for (int unsigned s = 0; s < PS; s++) begin
      if (32'(s) < 32'(sector)) begin
        rank = rank + CNT_W'(cmd_static.mask[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Event update: progress after the event, and the data job it starts.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_event
    prog_evt = prog_cur;
    push_b2h = 1'b0;
    push_enc = 1'b0;
    unique case (evt.kind)
      EVT_INIT: begin
        prog_evt            = '0;
        prog_evt.op         = cmd_op;
        prog_evt.sec_left   = evt.count;
        prog_evt.att_cnt    = evt.count;
        prog_evt.issue_open = is_prog;
        prog_evt.sched_sent = !is_prog;
        prog_evt.nst        = NST_OK;
      end
      EVT_ISSUED: begin
        prog_evt.copy_out    = prog_cur.copy_out + (CNT_W + 1)'(evt.count);
        prog_evt.sec_left    = prog_cur.sec_left - (CNT_W'(PS) - evt.count);
        prog_evt.issue_open  = 1'b0;
        prog_evt.frame       = evt.frame;
        prog_evt.frame_valid = evt.frame_valid;
      end
      EVT_H2B: begin
        // The copy count may go below zero until EVT_ISSUED adds the jobs issued.
        prog_evt.copy_out = prog_cur.copy_out - 1'b1;
        if (resp_err) begin
          prog_evt.axi_err = 1'b1;
        end
        // The first AXI error of the command names the status: a time-out or an error.
        if (resp_err && !prog_cur.axi_err) begin
          prog_evt.axi_timeout = evt.timeout;
        end
        if (resp_err || stop || cmd_static.raw) begin
          prog_evt.sec_left = prog_cur.sec_left - 1'b1;
        end else begin
          push_enc = 1'b1;
        end
      end
      EVT_CODEC: begin
        if (prog_cur.sec_left != '0) begin
          prog_evt.sec_left = prog_cur.sec_left - 1'b1;
        end
        if (evt.mode != CODEC_ENC) begin
          prog_evt.frame       = FRAME_W'(evt.slot >> SEC_W);
          prog_evt.frame_valid = 1'b1;
          unique case (sec_status_e'(evt.code))
            SEC_CLEAN, SEC_CORRECTED, SEC_DONE: begin
              // The failed mask keeps the sectors a retry reads again until they pass.
              prog_evt.failed = prog_cur.failed & ~sec_bit;
              if (!stop) begin
                push_b2h           = 1'b1;
                prog_evt.copy_out  = prog_cur.copy_out + 1'b1;
                prog_evt.delivered = prog_cur.delivered | sec_bit;
              end
              if (sec_corr && (evt.corrected > prog_cur.max_corr)) begin
                prog_evt.max_corr = evt.corrected;
              end
              if (sec_corr) begin
                prog_evt.total_corr = prog_cur.total_corr + 16'(evt.corrected);
              end
            end
            SEC_ERASED: begin
              // Final: an erased sector is not read again by a re-issue.
              prog_evt.erased    = prog_cur.erased | sec_bit;
              prog_evt.failed    = prog_cur.failed & ~sec_bit;
              prog_evt.delivered = prog_cur.delivered | sec_bit;
            end
            SEC_BUF_ECC: begin
              prog_evt.failed   = prog_cur.failed | sec_bit;
              prog_evt.fail_cnt = prog_cur.fail_cnt + 1'b1;
              prog_evt.buf_ecc  = 1'b1;
            end
            SEC_CRC_ERR: begin
              prog_evt.failed   = prog_cur.failed | sec_bit;
              prog_evt.fail_cnt = prog_cur.fail_cnt + 1'b1;
              prog_evt.crc_err  = 1'b1;
            end
            SEC_PAIR_ERR: begin
              // The codec's records of the sector did not pair, or its channel was being
              // flushed (the attempt is then read again like one a channel reset cut): its
              // slot holds undecoded flash data, never copied to the host.
              prog_evt.failed   = prog_cur.failed | sec_bit;
              prog_evt.fail_cnt = prog_cur.fail_cnt + 1'b1;
              if (evt.corrected == PAIR_FLUSHED) begin
                prog_evt.flush_cut = 1'b1;
              end else begin
                prog_evt.pair_err = 1'b1;
              end
            end
            default: begin
              prog_evt.failed   = prog_cur.failed | sec_bit;
              prog_evt.fail_cnt = prog_cur.fail_cnt + 1'b1;
              prog_evt.uncorr   = 1'b1;
            end
          endcase
        end
      end
      EVT_B2H: begin
        prog_evt.copy_out = prog_cur.copy_out - 1'b1;
        if (resp_err) begin
          prog_evt.axi_err = 1'b1;
        end
        if (resp_err && !prog_cur.axi_err) begin
          prog_evt.axi_timeout = evt.timeout;
        end
        // A double-bit buffer error in the copy: the host holds bad data for the sector.
        if (evt.buf_ecc) begin
          prog_evt.failed    = prog_cur.failed | sec_bit;
          prog_evt.fail_cnt  = prog_cur.fail_cnt + 1'b1;
          prog_evt.buf_ecc   = 1'b1;
          prog_evt.delivered = prog_cur.delivered & ~sec_bit;
        end
      end
      EVT_DONE: begin
        prog_evt.done_seen  = 1'b1;
        prog_evt.nst        = nand_status_e'(evt.code);
        prog_evt.plane_fail = evt.plane_fail;
        prog_evt.late       = prog_cur.late || evt.late;
        // A retry counts once its array read has reached the die.
        if (read_took) begin
          prog_evt.retry_open = 1'b0;
        end
        // A read ended early returns one result per decode job the adapter issued
        // (evt.count); the frame is the command's from its allocation and is released
        // only when those results are in, since the correction unit may still write it.
        if (is_read && nst_ends_read(evt.code)) begin
          prog_evt.sec_left = (evt.count > done_got) ? (evt.count - done_got) : '0;
          if (evt.frame_valid) begin
            prog_evt.frame       = evt.frame;
            prog_evt.frame_valid = 1'b1;
          end
        end
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Drain: the command has nothing outstanding; schedule, retry or complete.
  // ---------------------------------------------------------------------------------------
  assign data_drained = !prog_evt.issue_open && (prog_evt.sec_left == '0) &&
                        (prog_evt.copy_out == '0);

  idn_recovery #(
      .CFG        (CFG),
      .fe_static_t(fe_static_t),
      .fe_prog_t  (fe_prog_t)
  ) u_recovery (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .regs_i        (regs_i),
      .decide_i      (decide),
      .abort_i       (upd_abort_i),
      .stat_i        (cmd_static),
      .prog_i        (prog_evt),
      .stop_o        (rec_stop),
      .retry_o       (rec_retry),
      .retry_idx_o   (rec_retry_idx),
      .retry_mask_o  (rec_retry_mask),
      .reissue_o     (rec_reissue),
      .reissue_idx_o (rec_reissue_idx),
      .reissue_mask_o(rec_reissue_mask),
      .status_o      (rec_status),
      .abort_late_o  (rec_abort_late),
      .plane_fail_o  (rec_plane_fail)
  );

  // Sectors a re-issue reads: its result count.
  always_comb begin : proc_reissue_cnt
    reissue_cnt = '0;
    for (int unsigned s = 0; s < PS; s++) begin
      reissue_cnt = reissue_cnt + CNT_W'(rec_reissue_mask[s]);
    end
  end

  always_comb begin : proc_drain
    prog_next     = prog_evt;
    push_sched    = 1'b0;
    push_free     = 1'b0;
    push_cpl      = 1'b0;
    sched_retry   = 1'b0;
    sched_reissue = 1'b0;
    decide        = 1'b0;
    if (evt.kind == EVT_INIT) begin
      push_sched = !is_prog;
    end else if (is_prog && !prog_evt.sched_sent) begin
      // Program before the scheduler: all sectors encoded, or stopped and drained.
      if (data_drained && (evt.kind != EVT_DONE)) begin
        if (rec_stop || upd_ecc_i) begin
          push_free = prog_evt.frame_valid;
          decide    = 1'b1;
        end else begin
          push_sched    = 1'b1;
          prog_next.sched_sent = 1'b1;
        end
      end
    end else if (prog_evt.done_seen && data_drained) begin
      decide = 1'b1;
      if (is_read) begin
        push_free = prog_evt.frame_valid;
      end else if (is_prog) begin
        // Dropped from a scheduler queue: the sequencer never took the frame.
        push_free = prog_evt.frame_valid && (prog_evt.nst == NST_ABORTED);
      end
    end
    // A new attempt, never for a command whose record cannot be trusted. A retry reads the
    // failed sectors through the next table entry; a re-issue reads the sectors a channel
    // reset kept from host memory, at the same retry step. As for a retry, the sectors a
    // re-issue reads are in the failed mask until they pass, so a re-issue dropped by an
    // abort does not complete as if they had been delivered. The failure flags of the last
    // attempt are cleared: the new results decide.
    if (decide && (rec_retry || rec_reissue) && !upd_ecc_i) begin
      push_sched            = 1'b1;
      sched_retry           = rec_retry;
      sched_reissue         = !rec_retry;
      prog_next.sec_left    = rec_retry ? prog_evt.fail_cnt : reissue_cnt;
      prog_next.att_cnt     = rec_retry ? prog_evt.fail_cnt : reissue_cnt;
      prog_next.fail_cnt    = '0;
      prog_next.uncorr      = 1'b0;
      prog_next.crc_err     = 1'b0;
      prog_next.buf_ecc     = 1'b0;
      prog_next.pair_err    = 1'b0;
      prog_next.flush_cut   = 1'b0;
      prog_next.done_seen   = 1'b0;
      prog_next.frame_valid = 1'b0;
      prog_next.nst         = NST_OK;
      if (rec_retry) begin
        prog_next.retries    = prog_cur.retries + 1'b1;
        prog_next.retry_open = 1'b1;
      end else begin
        prog_next.failed   = rec_reissue_mask;
        prog_next.reissues = prog_cur.reissues + 1'b1;
      end
    end else if (decide) begin
      push_cpl = 1'b1;
    end
    // Record lost: nothing of the progress is trusted but the event's tag; the command ends
    // here (upd_ecc_i is set with upd_lost_i, so the event starts no data job). Its
    // completion is queued (upd_release_o), but the tag table holds the tag busy until
    // reset and drops its later events, so no response still on its way reaches a reuse.
    if (upd_lost_i) begin
      prog_next     = '0;
      push_sched    = 1'b0;
      push_free     = 1'b0;
      sched_retry   = 1'b0;
      sched_reissue = 1'b0;
      push_cpl      = 1'b1;
    end
  end

  assign release_tag   = live && push_cpl;
  assign upd_release_o = release_tag;
  assign upd_axi_err_o = live && !upd_lost_i && prog_evt.axi_err && !prog_cur.axi_err;
  assign upd_prog_o    = live ? prog_next : prog_cur;

  // ---------------------------------------------------------------------------------------
  // Action payloads
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_sched_payload
    sched_d = '0;
    sched_d.tag = evt.tag;
    sched_d.op = cmd_static.op;
    sched_d.die = cmd_static.die;
    sched_d.block = cmd_static.block;
    sched_d.page = cmd_static.page;
    sched_d.mask      = sched_retry ? rec_retry_mask :
                        (sched_reissue ? rec_reissue_mask : cmd_static.mask);
    sched_d.t = cmd_static.t;
    sched_d.raw = cmd_static.raw;
    sched_d.frame = prog_evt.frame;
    sched_d.retry_idx = sched_retry ? rec_retry_idx : (sched_reissue ? rec_reissue_idx : '0);
  end

  always_comb begin : proc_b2h_payload
    b2h_d          = '0;
    b2h_d.kind     = DMA_B2H;
    b2h_d.tag      = evt.tag;
    b2h_d.slot     = evt.slot;
    b2h_d.sg       = cmd_static.sg;
    b2h_d.sg_off   = cmd_static.raw ? SGOFF_W'(rank * SLOT_GRAN) : SGOFF_W'(rank * SEC_GRAN);
    b2h_d.len      = cmd_static.raw ? SGOFF_W'(SLOT_GRAN) : SGOFF_W'(SEC_GRAN);
    // Host metadata: the sector's granule after the data of all the command's sectors.
    b2h_d.meta     = cmd_static.meta_en;
    b2h_d.meta_off = SGOFF_W'(nsec * SEC_GRAN) + SGOFF_W'(rank);
  end

  // Metadata: user word, die, sector, block, page (little-endian), two zero bytes.
  always_comb begin : proc_enc_payload
    enc_d = '0;
    enc_d.mode = CODEC_ENC;
    enc_d.tag = evt.tag;
    enc_d.slot = evt.slot;
    enc_d.sector = sector;
    enc_d.t = cmd_static.t;
    enc_d.zero_count = '0;
    enc_d.meta = {
      16'h0000,
      16'(cmd_static.page),
      16'(cmd_static.block),
      8'(sector),
      8'(cmd_static.die),
      cmd_static.user_meta
    };
    // With host metadata the DMA wrote it into the slot at byte sector_bytes.
    enc_d.meta_in_slot = cmd_static.meta_en;
  end

  always_comb begin : proc_cpl_payload
    cpl_d                 = '0;
    cpl_d.tag             = 8'(evt.tag);
    cpl_d.status          = cpl_status;
    cpl_d.ring            = cmd_static.ring;
    // Retries the die read: a retry still open ended before its array read was sent.
    cpl_d.retries         = prog_evt.retries - 4'(prog_evt.retry_open);
    cpl_d.abort_late      = rec_abort_late;
    cpl_d.plane_fail      = rec_plane_fail;
    cpl_d.failed_mask     = MASK_BITS'(prog_evt.failed);
    cpl_d.erased_mask     = MASK_BITS'(prog_evt.erased);
    cpl_d.max_corrected   = prog_evt.max_corr;
    cpl_d.total_corrected = prog_evt.total_corr;
    cpl_d.desc_index      = cmd_static.desc_index;
    // A lost progress reports no results: only the tag, status, ring and index.
    if (upd_lost_i) begin
      cpl_d.retries         = '0;
      cpl_d.abort_late      = 1'b0;
      cpl_d.plane_fail      = '0;
      cpl_d.failed_mask     = '0;
      cpl_d.erased_mask     = '0;
      cpl_d.max_corrected   = '0;
      cpl_d.total_corrected = '0;
    end
  end

  assign free_d = prog_evt.frame;

  // Completion status: an uncorrectable error in the command's record overrides the
  // recovery's status; a data transfer whose first AXI error was the DMA's response
  // time-out completes ST_AXI_TIMEOUT instead of ST_AXI_ERROR.
  always_comb begin : proc_cpl_status
    cpl_status = rec_status;
    if (upd_ecc_i) begin
      cpl_status = ST_CTRL_ECC;
    end else if ((rec_status == ST_AXI_ERROR) && prog_evt.axi_timeout) begin
      cpl_status = ST_AXI_TIMEOUT;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Action queues
  // ---------------------------------------------------------------------------------------
  // Scheduler commands go to the per-die lists of idn_fe_schedq, which have room for one
  // command of every tag: the push is never refused.
  assign sched_valid_o = live && push_sched;
  assign sched_o       = sched_d;

  // Buffer-to-host jobs, encode jobs, frame releases and completions, and the space check
  // for the next event.
  idn_fe_actq #(
      .CFG         (CFG),
      .dma_wr_req_t(dma_wr_req_t),
      .codec_job_t (codec_job_t)
  ) u_actq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s1_valid_i  (upd_valid_i),
      .s1_kind_i   (evt.kind),
      .b2h_push_i  (live && push_b2h),
      .b2h_i       (b2h_d),
      .enc_push_i  (live && push_enc),
      .enc_i       (enc_d),
      .free_push_i (live && push_free),
      .free_i      (free_d),
      .cpl_push_i  (live && push_cpl),
      .cpl_i       (cpl_d),
      .room_o      (room_o),
      .b2h_valid_o (b2h_valid_o),
      .b2h_ready_i (b2h_ready_i),
      .b2h_o       (b2h_o),
      .enc_valid_o (enc_valid_o),
      .enc_ready_i (enc_ready_i),
      .enc_o       (enc_o),
      .free_valid_o(free_valid_o),
      .free_ready_i(free_ready_i),
      .free_frame_o(free_frame_o),
      .cpl_valid_o (cpl_valid_o),
      .cpl_ready_i (cpl_ready_i),
      .cpl_o       (cpl_o),
      .idle_o      (actq_idle)
  );

  // Corrected bits of this cycle's sector result, registered for the status port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= '0;
    end else if (live && sec_corr) begin
      corrected_q <= 16'(evt.corrected);
    end else begin
      corrected_q <= '0;
    end
  end

  assign corrected_bits_o = corrected_q;

  // A re-issue, as a pulse for the channel of the command's die (REG_STAT_REISSUE).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reissue_q <= '0;
    end else if (live && push_sched && sched_reissue) begin
      reissue_q <= NUM_CH'(1) << (cmd_static.die >> LDIE_W);
    end else begin
      reissue_q <= '0;
    end
  end

  assign reissue_o = reissue_q;
  assign idle_o = actq_idle;

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_init_finishes_nothing :
  assert property (@(posedge clk_i)
    (live && (evt.kind == EVT_INIT)) |-> !(push_cpl || push_free || push_b2h || push_enc));
  assert_no_data_job_after_stop :
  assert property (@(posedge clk_i) (live && stop) |-> !(push_b2h || push_enc));
  assert_reissue_and_retry_exclusive :
  assert property (@(posedge clk_i) (live && sched_reissue) |-> !sched_retry);
  assert_reissue_pulse_onehot :
  assert property (@(posedge clk_i) $onehot0(reissue_q));
  assert_sector_result_within_mask :
  assert property (@(posedge clk_i)
    (live && !upd_ecc_i && (evt.kind == EVT_CODEC) && (evt.mode != CODEC_ENC)) |->
    ((sec_bit & ~cmd_static.mask) == '0));
  assert_time_out_is_an_axi_error :
  assert property (@(posedge clk_i)
    (live && ((evt.kind == EVT_H2B) || (evt.kind == EVT_B2H)) && evt.timeout) |-> resp_err);
  assert_lost_progress_ends_command :
  assert property (@(posedge clk_i)
    (live && upd_lost_i) |-> (upd_ecc_i && push_cpl && !push_sched && !push_free && !push_b2h &&
                              !push_enc && (evt.kind != EVT_INIT)));
  assert_open_retry_is_counted :
  assert property (@(posedge clk_i) (live && prog_evt.retry_open) |-> (prog_evt.retries != '0));
  assert_read_sent_only_for_a_read :
  assert property (@(posedge clk_i) (live && read_took) |-> is_read);
  assert_untrusted_record_never_retried :
  assert property (@(posedge clk_i) (live && upd_ecc_i) |-> !(sched_retry || sched_reissue));
`endif

endmodule
