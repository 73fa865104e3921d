// idn_fe_fetch: descriptor fetch from the four submission rings into one descriptor buffer
// per ring, and the hand-over of buffered descriptors to the control unit. The fetch keeps
// every ring's buffer topped up, round robin over the rings with descriptors posted and
// room for a whole job, whatever the weights. The hand-over is where the rings' shares are
// decided: deficit round-robin by descriptors (idn_fe_drr; weights and arbitration bursts
// from regs_i), gated by the per-ring bandwidth regulators (idn_fe_regul). A job reads up
// to desc_prefetch descriptors, never across the wrap, into positions reserved at issue, so
// a ring's descriptors leave in ring order. The reported head advances when a descriptor
// leaves (or is dropped). Up to FETCH_JOBS jobs are in flight (job id in the slot field).
// A SLVERR/DECERR response drops its descriptor (err_desc_o); a response with last before
// the job's count also drops the job's other positions; drop_cnt_o counts the dropped. The
// buffers share one idn_ram_2p; each entry has SECDED check bits on two words, the header
// (dwords 0 to 3, with the tag) and the scatter list, decoded from the read register in the
// control unit's capture cycle: single errors corrected (fix_cnt_o), double errors flagged
// per word (stage_*_err_o). The staged ring and index come from flops.
// Latency: issue one cycle after the grant; a buffered descriptor is offered two cycles
// after its response. Throughput: one job every second cycle, one descriptor per cycle in
// and out. Handshakes: valid/ready on the job and staging ports; responses always taken.
module idn_fe_fetch #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type dma_rd_req_t = logic,
    parameter type dma_rd_rsp_t = logic,
    parameter type fe_stage_t = logic
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t                                          regs_i,
    input  idn_enc_pkg::idn_reg_cmd_t                                       reg_cmd_i,
    // Descriptor read jobs to the DMA
    output logic                                                            req_valid_o,
    input  logic                                                            req_ready_i,
    output dma_rd_req_t                                                     req_o,
    // Descriptor responses (DMA_DESC_RD only), always accepted
    input  logic                                                            rsp_valid_i,
    input  dma_rd_rsp_t                                                     rsp_i,
    // Staged descriptors to the control unit
    output logic                                                            stage_valid_o,
    input  logic                                                            stage_ready_i,
    output fe_stage_t                                                       stage_o,
    output logic                                                            stage_hdr_err_o,
    output logic                                                            stage_seg_err_o,
    // Status
    output logic                      [3:0][idn_cfg_pkg::RING_IDX_BITS-1:0] ring_head_o,
    output logic                                                            err_desc_o,
    output logic                      [2:0]                                 drop_cnt_o,
    output logic                      [1:0]                                 fix_cnt_o,
    output logic                                                            idle_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned PF = CFG.desc_prefetch;
  // Descriptors buffered per ring: four fetch jobs, so that jobs are in flight while the
  // control unit takes from the rest (doc/units/frontend.rst, "Descriptor fetch").
  localparam int unsigned RD_W = idn_cfg_pkg::clog2_min1(PF) + 2;
  localparam int unsigned RD = 1 << RD_W;
  localparam int unsigned RING_W = 2;
  localparam int unsigned SP_W = RING_W + RD_W;
  localparam int unsigned SD = NR * RD;
  localparam int unsigned RES_W = RD_W + 1;
  localparam int unsigned IDX_W = idn_cfg_pkg::RING_IDX_BITS;
  localparam int unsigned SIZE_W = IDX_W + 1;
  localparam int unsigned CNT_W = 3;
  localparam int unsigned DESC_SHIFT = $clog2(idn_cfg_pkg::DESC_BYTES);
  // SECDED words of a stored descriptor: the header (every field but the scatter list,
  // with the tag) and the scatter list.
  localparam int unsigned SEG_W = idn_cfg_pkg::SG_SEGMENTS * idn_enc_pkg::SEG_BITS;
  localparam int unsigned HDR_W = $bits(idn_enc_pkg::desc_t) - SEG_W;
  localparam int unsigned HDR_CHK = idn_secded_pkg::check_bits(HDR_W);
  localparam int unsigned SEG_CHK = idn_secded_pkg::check_bits(SEG_W);
  // Sectors of a descriptor's mask, kept per buffer position for the regulators' charge.
  localparam int unsigned MASK_BITS = 16;
  localparam int unsigned SECT_W = $clog2(MASK_BITS + 1);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_fetch: invalid configuration");
  end
  if ($bits(dma_rd_req_t) <= 1) begin : gen_req_check
    $error("idn_fe_fetch: dma_rd_req_t not overridden");
  end
  if ($bits(dma_rd_rsp_t) <= 1) begin : gen_rsp_check
    $error("idn_fe_fetch: dma_rd_rsp_t not overridden");
  end
  if ($bits(fe_stage_t) <= 1) begin : gen_stage_check
    $error("idn_fe_fetch: fe_stage_t not overridden");
  end
  if (NR != (1 << RING_W)) begin : gen_ring_check
    $error("idn_fe_fetch: the turn wraps over four rings");
  end
  if (PF >= (1 << CNT_W) || RD < 4 * PF) begin : gen_prefetch_check
    $error("idn_fe_fetch: a ring buffer holds four fetch jobs");
  end
  if (idn_cfg_pkg::slot_bits(CFG) < FETCH_JOB_BITS) begin : gen_job_check
    $error("idn_fe_fetch: dma_rd_req_t.slot too narrow for the fetch job id");
  end

  // ---------------------------------------------------------------------------------------
  // Ring state
  // ---------------------------------------------------------------------------------------
  logic        [            NR-1:0][                      IDX_W-1:0] tail_q;
  logic        [            NR-1:0][                      IDX_W-1:0] head_q;
  logic        [            NR-1:0][                      IDX_W-1:0] rhead_q;
  logic        [            NR-1:0][                     SIZE_W-1:0] ring_size;
  logic        [            NR-1:0][                      IDX_W-1:0] ring_mask;
  logic        [            NR-1:0][                      IDX_W-1:0] avail;
  logic        [            NR-1:0][                     SIZE_W-1:0] to_wrap;
  logic        [            NR-1:0][                      CNT_W-1:0] next_cnt;
  logic        [            NR-1:0][                      CNT_W-1:0] next_cnt_q;
  logic        [            NR-1:0][idn_cfg_pkg::HOST_ADDR_BITS-1:0] next_addr_q;
  logic        [            NR-1:0]                                  posted;

  // Fetch jobs in flight
  logic        [    FETCH_JOBS-1:0]                                  job_busy_q;
  logic        [    FETCH_JOBS-1:0][                     RING_W-1:0] job_ring_q;
  logic        [    FETCH_JOBS-1:0][                       SP_W-1:0] job_pos_q;
  logic        [    FETCH_JOBS-1:0]                                  job_lowest;
  logic                                                              job_free_any;
  logic        [FETCH_JOB_BITS-1:0]                                  job_free_id;
  logic        [            NR-1:0]                                  ring_in_flight;

  // Ring buffers: positions {ring, index within the ring's region}
  logic        [            SD-1:0]                                  filled_q;
  logic        [            SD-1:0]                                  drop_q;
  logic        [            NR-1:0][                       RD_W-1:0] wp_q;
  logic        [            NR-1:0][                       RD_W-1:0] rp_q;
  logic        [            NR-1:0][                      RES_W-1:0] res_q;
  logic        [            NR-1:0][                      RES_W-1:0] room;
  logic        [            NR-1:0][                       SP_W-1:0] head_pos;
  logic        [            NR-1:0]                                  head_ok;
  logic        [            NR-1:0]                                  head_drop;
  logic        [            NR-1:0]                                  ring_pop;
  logic                                                              out_valid_q;

  // Fetch turn and issue
  logic        [            NR-1:0]                                  fetch_ready;
  logic        [            NR-1:0]                                  fetch_gnt;
  logic        [        RING_W-1:0]                                  fetch_ring;
  logic                                                              fetch_grant;
  logic                                                              can_issue;
  logic                                                              issue;
  logic        [         CNT_W-1:0]                                  issue_cnt;
  logic                                                              req_valid_q;
  dma_rd_req_t                                                       req_q;

  // Hand-over turn, regulators and buffer reads
  logic        [            NR-1:0]                                  take_backlog;
  logic        [            NR-1:0]                                  take_pass;
  logic        [            NR-1:0]                                  take_hold;
  logic        [            SD-1:0][                     SECT_W-1:0] sect_q;
  logic        [            NR-1:0][                     SECT_W-1:0] head_sect;
  logic        [        RING_W-1:0]                                  take_ring;
  logic                                                              take_grant;
  logic                                                              rd_issue;
  logic                                                              stage_pop;

  // Responses
  desc_t                                                             rsp_desc;
  logic        [        SECT_W-1:0]                                  rsp_sect;
  logic        [FETCH_JOB_BITS-1:0]                                  rsp_job;
  logic                                                              rsp_err;
  logic                                                              rsp_take;
  logic        [        RING_W-1:0]                                  rsp_ring;

  // A stored descriptor: its two words' check bits and the descriptor.
  typedef struct packed {
    logic [HDR_CHK-1:0] hdr_chk;
    logic [SEG_CHK-1:0] seg_chk;
    desc_t              desc;
  } stored_t;

  stored_t                             wr_word;
  stored_t                             rd_word;
  logic    [     IDX_W-1:0]            out_index_q;
  logic    [    RING_W-1:0]            out_sel_q;
  logic    [FETCH_JOBS-1:0][CNT_W-1:0] job_left_q;
  logic    [     CNT_W-1:0]            rsp_rest;
  logic                                rsp_cut;
  logic                                hdr_corr;
  logic                                seg_corr;

  // Per ring: descriptors posted, the size of the next job and its address, registered.
  // They lag the pointers by one cycle, which is safe: after an issue the job register
  // holds a request for at least one cycle, so no ring is granted before they settle.
  always_comb begin : proc_ring_next
    for (int unsigned r = 0; r < NR; r++) begin
      ring_size[r] = SIZE_W'(1) << regs_i.ring_size_log2[r];
      ring_mask[r] = IDX_W'(ring_size[r] - SIZE_W'(1));
      avail[r]     = (tail_q[r] - head_q[r]) & ring_mask[r];
      to_wrap[r]   = ring_size[r] - SIZE_W'(head_q[r]);
      next_cnt[r]  = CNT_W'(PF);
      if (avail[r] < IDX_W'(next_cnt[r])) begin
        next_cnt[r] = CNT_W'(avail[r]);
      end
      if (to_wrap[r] < SIZE_W'(next_cnt[r])) begin
        next_cnt[r] = CNT_W'(to_wrap[r]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_cnt_q <= '0;
    end else begin
      next_cnt_q <= next_cnt;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NR; r++) begin
      next_addr_q[r] <= regs_i.ring_base[r] +
                        (idn_cfg_pkg::HOST_ADDR_BITS'(head_q[r]) << DESC_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fetch: a ring is ready while descriptors are posted, the block is enabled and its
  // buffer has room for the whole next job (its size: the prefetch depth, or what is posted
  // up to the wrap), so every job is as large as the ring allows. The fetch ignores the
  // weights: each ring with work keeps its buffer topped up, and the shares are decided at
  // the hand-over. Round robin over the ready rings (idn_rr_arb); a grant waiting for a job
  // id or the job register is held while its ring stays ready.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_fetch_ready
    for (int unsigned r = 0; r < NR; r++) begin
      posted[r]      = regs_i.enable && (next_cnt_q[r] != '0);
      fetch_ready[r] = posted[r] && (room[r] >= RES_W'(next_cnt_q[r]));
    end
  end

  idn_rr_arb #(
      .N(NR)
  ) u_fetch_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (fetch_ready),
      .ack_i  (issue),
      .gnt_o  (fetch_gnt),
      .idx_o  (fetch_ring),
      .valid_o(fetch_grant)
  );

  assign can_issue = job_free_any && !req_valid_q;
  assign issue     = fetch_grant && can_issue;

  // Descriptors in the job: prefetch depth, limited by what is posted, the wrap and room.
  always_comb begin : proc_issue_cnt
    issue_cnt = next_cnt_q[fetch_ring];
    if (room[fetch_ring] < RES_W'(issue_cnt)) begin
      issue_cnt = CNT_W'(room[fetch_ring]);
    end
  end

  // Lowest free job id (one-hot, then encoded).
  assign job_lowest = ~job_busy_q & (job_busy_q + 1'b1);

  always_comb begin : proc_job_free
    job_free_any = (job_busy_q != '1);
    job_free_id  = '0;
    for (int unsigned j = 0; j < FETCH_JOBS; j++) begin
      job_free_id |= job_lowest[j] ? FETCH_JOB_BITS'(j) : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Doorbells, heads and the job register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      head_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (reg_cmd_i.doorbell[r]) begin
          tail_q[r] <= reg_cmd_i.ring_tail[r];
        end
        if (issue && (fetch_ring == RING_W'(r))) begin
          head_q[r] <= (head_q[r] + IDX_W'(issue_cnt)) & ring_mask[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_q <= '0;
      req_q.kind <= DMA_DESC_RD;
      req_q.ring <= fetch_ring;
      req_q.slot <= $bits(req_q.slot)'(job_free_id);
      req_q.count <= issue_cnt;
      req_q.addr <= next_addr_q[fetch_ring];
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;

  // ---------------------------------------------------------------------------------------
  // Job table
  // ---------------------------------------------------------------------------------------
  assign rsp_job     = FETCH_JOB_BITS'(rsp_i.slot);
  assign rsp_err     = (rsp_i.resp == AXI_RESP_SLVERR) || (rsp_i.resp == AXI_RESP_DECERR);
  assign rsp_take    = rsp_valid_i && (rsp_i.kind == DMA_DESC_RD);
  assign rsp_ring    = job_ring_q[rsp_job];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q <= '0;
    end else begin
      for (int unsigned j = 0; j < FETCH_JOBS; j++) begin
        if (issue && (job_free_id == FETCH_JOB_BITS'(j))) begin
          job_busy_q[j] <= 1'b1;
        end else if (rsp_take && rsp_i.last && (rsp_job == FETCH_JOB_BITS'(j))) begin
          job_busy_q[j] <= 1'b0;
        end
      end
    end
  end

  // Descriptors of each job still to come; a response with last before the count ends the
  // job early, and the positions left (rsp_rest) are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_left_q <= '0;
    end else begin
      for (int unsigned j = 0; j < FETCH_JOBS; j++) begin
        if (issue && (job_free_id == FETCH_JOB_BITS'(j))) begin
          job_left_q[j] <= issue_cnt;
        end else if (rsp_take && (rsp_job == FETCH_JOB_BITS'(j))) begin
          job_left_q[j] <= rsp_i.last ? '0 : job_left_q[j] - 1'b1;
        end
      end
    end
  end

  assign rsp_rest = job_left_q[rsp_job] - CNT_W'(1);
  assign rsp_cut  = rsp_take && rsp_i.last && (rsp_rest != '0);

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < FETCH_JOBS; j++) begin
      if (issue && (job_free_id == FETCH_JOB_BITS'(j))) begin
        job_ring_q[j] <= fetch_ring;
        job_pos_q[j]  <= {fetch_ring, wp_q[fetch_ring]};
      end else if (rsp_take && (rsp_job == FETCH_JOB_BITS'(j))) begin
        job_pos_q[j] <= {job_pos_q[j][SP_W-1:RD_W], job_pos_q[j][RD_W-1:0] + RD_W'(1)};
      end
    end
  end

  always_comb begin : proc_ring_in_flight
    ring_in_flight = '0;
    for (int unsigned j = 0; j < FETCH_JOBS; j++) begin
      ring_in_flight[job_ring_q[j]] |= job_busy_q[j];
    end
  end

  // A position after a job's response at pos, within the rest of the job (1 .. rest places
  // on, in the same ring's region; a job never wraps its ring's region past its start).
  function automatic logic cut_pos(input logic [SP_W-1:0] pos, input logic [CNT_W-1:0] rest,
                                   input logic [SP_W-1:0] p);
    logic [RD_W-1:0] ahead;
    ahead = p[RD_W-1:0] - pos[RD_W-1:0];
    return (p[SP_W-1:RD_W] == pos[SP_W-1:RD_W]) && (ahead != '0) && (32'(ahead) <= 32'(rest));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Ring buffers: positions reserved at issue, filled by responses, read in ring order.
  // A dropped descriptor at the head of a buffer is skipped in the cycle it is seen.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_heads
    for (int unsigned r = 0; r < NR; r++) begin
      head_pos[r]     = {RING_W'(r), rp_q[r]};
      head_ok[r]      = filled_q[head_pos[r]] && !drop_q[head_pos[r]];
      head_drop[r]    = filled_q[head_pos[r]] && drop_q[head_pos[r]];
      head_sect[r]    = sect_q[head_pos[r]];
      room[r]         = RES_W'(RD) - res_q[r];
      take_backlog[r] = posted[r] || ring_in_flight[r] || (res_q[r] != '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Hand-over: the regulators pass over a ring whose bucket is spent; the deficit
  // round-robin shares the hand-overs by the weights among the rings passed, a turn taking
  // up to the ring's arbitration burst.
  // ---------------------------------------------------------------------------------------
  idn_fe_regul #(
      .CFG   (CFG),
      .SECT_W(SECT_W)
  ) u_regul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rate_i        (regs_i.ring_rate),
      .wc_i          (regs_i.ring_rate_wc),
      .depth_i       (regs_i.ring_burst),
      .ready_i       (head_ok),
      .take_i        (rd_issue),
      .take_ring_i   (take_ring),
      .take_sectors_i(head_sect[take_ring]),
      .pass_o        (take_pass),
      .hold_o        (take_hold)
  );

  idn_fe_drr #(
      .NR(NR)
  ) u_take_drr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ready_i  (take_pass),
      .hold_i   (take_hold),
      .backlog_i(take_backlog),
      .weight_i (regs_i.ring_weight),
      .burst_i  (regs_i.arb_burst),
      .turn_o   (take_ring),
      .grant_o  (take_grant),
      .issue_i  (rd_issue)
  );

  assign stage_pop = out_valid_q && stage_ready_i;
  assign rd_issue  = take_grant && (!out_valid_q || stage_pop);

  always_comb begin : proc_ring_pop
    for (int unsigned r = 0; r < NR; r++) begin
      ring_pop[r] = head_drop[r] || (rd_issue && (take_ring == RING_W'(r)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q    <= '0;
      drop_q      <= '0;
      wp_q        <= '0;
      rp_q        <= '0;
      res_q       <= '0;
      out_valid_q <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (issue && (fetch_ring == RING_W'(r))) begin
          wp_q[r] <= wp_q[r] + RD_W'(issue_cnt);
        end
        if (ring_pop[r]) begin
          rp_q[r] <= rp_q[r] + RD_W'(1);
        end
        res_q[r] <= res_q[r] + ((issue && (fetch_ring == RING_W'(r))) ?
                                RES_W'(issue_cnt) : RES_W'(0)) -
                    (ring_pop[r] ? RES_W'(1) : RES_W'(0));
      end
      // A position is filled by its response and freed when read or skipped; a response
      // never targets a position being read (it is reserved and not yet filled).
      for (int unsigned p = 0; p < SD; p++) begin
        if (rsp_take && (job_pos_q[rsp_job] == SP_W'(p))) begin
          filled_q[p] <= 1'b1;
          drop_q[p]   <= rsp_err;
        end else if (rsp_cut && cut_pos(job_pos_q[rsp_job], rsp_rest, SP_W'(p))) begin
          filled_q[p] <= 1'b1;
          drop_q[p]   <= 1'b1;
        end else if (ring_pop[p>>RD_W] && (head_pos[p>>RD_W] == SP_W'(p))) begin
          filled_q[p] <= 1'b0;
        end
      end
      if (rd_issue) begin
        out_valid_q <= 1'b1;
      end else if (stage_pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Reported head: one past the last descriptor of the ring that left its buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rhead_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NR; r++) begin
        if (ring_pop[r]) begin
          rhead_q[r] <= (rhead_q[r] + IDX_W'(1)) & ring_mask[r];
        end
      end
    end
  end

  // Sectors charged by the regulators: the mask's for a read or program, none otherwise.
  assign rsp_desc = desc_t'(rsp_i.data);

  if ($bits(rsp_desc.sector_mask) != MASK_BITS) begin : gen_mask_check
    $error("idn_fe_fetch: MASK_BITS differs from the descriptor's sector mask");
  end

  always_comb begin : proc_rsp_sect
    rsp_sect = '0;
    if ((rsp_desc.opcode == DESC_OP_READ) || (rsp_desc.opcode == DESC_OP_PROGRAM)) begin
      rsp_sect = SECT_W'($countones(rsp_desc.sector_mask));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < SD; p++) begin
      if (rsp_take && (job_pos_q[rsp_job] == SP_W'(p))) begin
        sect_q[p] <= rsp_sect;
      end
    end
  end

  // Check bits of the two words, written with the descriptor.
  assign wr_word.desc = rsp_desc;

  idn_secded_enc #(
      .DATA_BITS(HDR_W)
  ) u_hdr_enc (
      .data_i (wr_word.desc[HDR_W-1:0]),
      .check_o(wr_word.hdr_chk)
  );

  idn_secded_enc #(
      .DATA_BITS(SEG_W)
  ) u_seg_enc (
      .data_i (wr_word.desc[HDR_W+:SEG_W]),
      .check_o(wr_word.seg_chk)
  );

  idn_ram_2p #(
      .DEPTH(SD),
      .WIDTH($bits(stored_t))
  ) u_stage_ram (
      .clk_i    (clk_i),
      .wr_en_i  (rsp_take && !rsp_err),
      .wr_addr_i(job_pos_q[rsp_job]),
      .wr_data_i(wr_word),
      .rd_en_i  (rd_issue),
      .rd_addr_i(head_pos[take_ring]),
      .rd_data_o(rd_word)
  );

  // Ring and index of the descriptor in the read register: the ring granted and its
  // reported head (the descriptors of a ring leave in ring order).
  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      out_sel_q   <= take_ring;
      out_index_q <= rhead_q[take_ring];
    end
  end

  // Decode of the read register, in the control unit's capture cycle.
  idn_secded_dec #(
      .DATA_BITS(HDR_W)
  ) u_hdr_dec (
      .data_i (rd_word.desc[HDR_W-1:0]),
      .check_i(rd_word.hdr_chk),
      .data_o (stage_o.desc[HDR_W-1:0]),
      .corr_o (hdr_corr),
      .err_o  (stage_hdr_err_o)
  );

  idn_secded_dec #(
      .DATA_BITS(SEG_W)
  ) u_seg_dec (
      .data_i (rd_word.desc[HDR_W+:SEG_W]),
      .check_i(rd_word.seg_chk),
      .data_o (stage_o.desc[HDR_W+:SEG_W]),
      .corr_o (seg_corr),
      .err_o  (stage_seg_err_o)
  );

  assign stage_o.ring  = out_sel_q;
  assign stage_o.index = out_index_q;

  // Corrected words, counted once per descriptor handed over.
  assign fix_cnt_o     = stage_pop ? (2'(hdr_corr) + 2'(seg_corr)) : 2'd0;

  // Descriptors dropped: each failed response, and the rest of a job ended early.
  assign drop_cnt_o    = 3'(rsp_take && rsp_err) + (rsp_cut ? 3'(rsp_rest) : 3'd0);

  assign stage_valid_o = out_valid_q;
  assign ring_head_o   = rhead_q;
  assign err_desc_o    = rsp_take && rsp_err;
  assign idle_o        = (job_busy_q == '0) && (res_q == '0) && !out_valid_q && !req_valid_q;

  // Fields of the shared register and response structs this unit does not read.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, reg_cmd_i, rsp_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_issue_has_room :
  assert property (@(posedge clk_i) issue |-> fetch_ready[fetch_ring]);
  assert_req_valid_held :
  assert property (@(posedge clk_i) (req_valid_o && !req_ready_i) |=> req_valid_o);
  assert_req_stable :
  assert property (@(posedge clk_i) (req_valid_o && !req_ready_i) |=> $stable(req_o));
  assert_issue_count_nonzero :
  assert property (@(posedge clk_i) issue |-> (issue_cnt != '0));
  assert_buffer_no_overflow :
  assert property (@(posedge clk_i) issue |-> (RES_W'(issue_cnt) <= room[fetch_ring]));
  assert_response_to_busy_job :
  assert property (@(posedge clk_i) rsp_take |-> job_busy_q[rsp_job]);
  assert_response_to_free_position :
  assert property (@(posedge clk_i) rsp_take |-> !filled_q[job_pos_q[rsp_job]]);
  assert_response_in_its_ring :
  assert property (@(posedge clk_i) rsp_take |-> (job_pos_q[rsp_job][SP_W-1:RD_W] == rsp_ring));
  assert_read_of_valid_head :
  assert property (@(posedge clk_i) rd_issue |-> head_ok[take_ring]);
  assert_handover_of_a_passed_ring :
  assert property (@(posedge clk_i) rd_issue |-> take_pass[take_ring]);
  assert_fetch_grant_one_hot :
  assert property (@(posedge clk_i) fetch_grant |-> $onehot(fetch_gnt));
  assert_fetch_grant_matches_ring :
  assert property (@(posedge clk_i) fetch_grant |-> fetch_gnt[fetch_ring]);
  assert_fetch_job_whole :
  assert property (@(posedge clk_i) issue |-> (issue_cnt == next_cnt_q[fetch_ring]));
  assert_stage_valid_held :
  assert property (@(posedge clk_i) (stage_valid_o && !stage_ready_i) |=> stage_valid_o);
`endif

endmodule
