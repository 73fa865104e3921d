// idn_fe_fetch: descriptor fetch from the four submission rings in host memory. A ring
// with tail != head has work and keeps requesting while it has. Weighted round-robin by
// descriptors (deficit round-robin): a ring's turn adds its weight (regs_i, 0 counts as 1)
// to its descriptor allowance; while the allowance is positive it fetches DMA_DESC_RD jobs
// of up to desc_prefetch consecutive descriptors from the fetch pointer, never across the
// ring wrap and never more than the staging FIFO has reserved room for, and each job's
// descriptors are taken off the allowance (a job may overdraw it by less than
// desc_prefetch, repaid in later turns). The turn passes to the next ring with work when
// the allowance is used up or the ring runs out of work (a ring without work keeps no
// positive allowance), so over many turns each busy ring fetches in proportion to its
// weight while jobs stay desc_prefetch long. The fetch pointer advances when the job is issued; the head reported
// to the register file advances only when a descriptor leaves the staging FIFO (or is
// dropped), so firmware never reuses a ring entry the block has not finished reading.
// Up to FETCH_JOBS jobs are in flight; the job id travels in dma_rd_req_t.slot and comes
// back in dma_rd_rsp_t.slot. Each job owns consecutive staging positions reserved at issue,
// so descriptors leave the staging FIFO in issue order (ring order is kept) whatever the
// order of responses between jobs. A response with SLVERR/DECERR drops its descriptor and
// pulses err_desc_o. Staging storage is an idn_ram_2p; its read register is the output
// register. Latency: issue one cycle after the grant; a staged descriptor is offered two
// cycles after its response. Throughput: one job every second cycle, one descriptor per
// cycle in and out; the turn changes in the cycle its last job issues. Handshakes: valid/ready on the job and staging ports; responses are
// always accepted.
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
    // Status
    output logic                      [3:0][idn_cfg_pkg::RING_IDX_BITS-1:0] ring_head_o,
    output logic                                                            err_desc_o,
    output logic                                                            idle_o
);

  import idn_enc_pkg::*;
  import idn_fe_pkg::*;

  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned PF = CFG.desc_prefetch;
  localparam int unsigned SD = FETCH_JOBS * PF;
  localparam int unsigned SP_W = idn_cfg_pkg::clog2_min1(SD);
  localparam int unsigned RES_W = $clog2(SD + 1);
  localparam int unsigned IDX_W = idn_cfg_pkg::RING_IDX_BITS;
  localparam int unsigned SIZE_W = IDX_W + 1;
  localparam int unsigned CNT_W = 3;
  localparam int unsigned WEIGHT_W = 8;
  // Allowance: from -(desc_prefetch - 1) to the largest weight, signed.
  localparam int unsigned DEF_W = WEIGHT_W + 2;
  localparam int unsigned RING_W = 2;
  localparam int unsigned DESC_SHIFT = $clog2(idn_cfg_pkg::DESC_BYTES);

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
  logic        [            NR-1:0]                                  has_work;
  logic        [            NR-1:0][                      CNT_W-1:0] next_cnt;
  logic        [            NR-1:0][                      CNT_W-1:0] next_cnt_q;
  logic        [            NR-1:0][idn_cfg_pkg::HOST_ADDR_BITS-1:0] next_addr_q;

  // Fetch jobs in flight
  logic        [    FETCH_JOBS-1:0]                                  job_busy_q;
  logic        [    FETCH_JOBS-1:0][                     RING_W-1:0] job_ring_q;
  logic        [    FETCH_JOBS-1:0][                       SP_W-1:0] job_pos_q;
  logic        [    FETCH_JOBS-1:0][                      IDX_W-1:0] job_idx_q;
  logic                                                              job_free_any;
  logic        [FETCH_JOB_BITS-1:0]                                  job_free_id;

  // Staging FIFO
  logic        [            SD-1:0]                                  filled_q;
  logic        [            SD-1:0]                                  drop_q;
  logic        [            SD-1:0][                     RING_W-1:0] pos_ring_q;
  logic        [            SD-1:0][                      IDX_W-1:0] pos_idx_q;
  logic        [        RING_W-1:0]                                  rd_ring;
  logic        [          SP_W-1:0]                                  wp_q;
  logic        [          SP_W-1:0]                                  rp_q;
  logic        [         RES_W-1:0]                                  res_q;
  logic        [         RES_W-1:0]                                  room;
  logic                                                              out_valid_q;

  // Turn, remaining weight and issue
  logic        [        RING_W-1:0]                                  turn_q;
  logic        [        RING_W-1:0]                                  gnt_idx;
  logic        [        RING_W-1:0]                                  next_turn;
  logic signed [         DEF_W-1:0]                                  deficit_q    [NR];
  logic signed [         DEF_W-1:0]                                  deficit_d    [NR];
  logic signed [         DEF_W-1:0]                                  allowance;
  logic                                                              can_issue;
  logic                                                              turn_end;
  logic                                                              issue;
  logic        [         CNT_W-1:0]                                  issue_cnt;
  logic                                                              req_valid_q;
  dma_rd_req_t                                                       req_q;

  // Responses and staging reads
  logic        [FETCH_JOB_BITS-1:0]                                  rsp_job;
  logic                                                              rsp_err;
  logic                                                              rsp_take;
  logic                                                              rd_skip;
  logic                                                              rd_issue;
  logic                                                              stage_pop;
  fe_stage_t                                                         wr_entry;

  function automatic logic [SP_W-1:0] pos_add(input logic [SP_W-1:0] pos,
                                              input logic [CNT_W-1:0] n);
    logic [SP_W:0] sum;
    sum = {1'b0, pos} + (SP_W + 1)'(n);
    return (sum >= (SP_W + 1)'(SD)) ? SP_W'(sum - (SP_W + 1)'(SD)) : SP_W'(sum);
  endfunction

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

  // A ring has work while descriptors are posted and the block is enabled; the request does
  // not drop while a job waits for the DMA, so the ring keeps its turn.
  always_comb begin : proc_has_work
    for (int unsigned r = 0; r < NR; r++) begin
      has_work[r] = regs_i.enable && (next_cnt_q[r] != '0);
    end
  end

  // The next ring with work after the current one (the current one last).
  always_comb begin : proc_next_turn
    next_turn = gnt_idx;
    for (int unsigned k = NR; k >= 1; k--) begin
      if (has_work[RING_W'(gnt_idx+RING_W'(k))]) begin
        next_turn = RING_W'(gnt_idx + RING_W'(k));
      end
    end
  end

  // A weight of 0 counts as 1.
  function automatic logic signed [DEF_W-1:0] weight_of(input logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? DEF_W'(1) : DEF_W'(weight);
  endfunction

  assign gnt_idx = turn_q;
  assign allowance = deficit_q[gnt_idx];
  assign can_issue = job_free_any && (room != '0) && !req_valid_q;
  assign issue = has_work[gnt_idx] && (allowance > 0) && can_issue;
  assign turn_end = !has_work[gnt_idx] || (allowance <= 0) || (issue && (allowance <= $signed(
      DEF_W'(issue_cnt)
  )));
  assign room = RES_W'(SD) - res_q;

  // Allowances: the job's descriptors come off the ring in its turn; a ring that leaves its
  // turn without work drops what is left; the ring that takes the turn adds its weight.
  always_comb begin : proc_deficit
    for (int unsigned r = 0; r < NR; r++) begin
      deficit_d[r] = deficit_q[r];
      if (issue && (gnt_idx == RING_W'(r))) begin
        deficit_d[r] = deficit_d[r] - $signed(DEF_W'(issue_cnt));
      end
      if (turn_end && (gnt_idx == RING_W'(r)) && !has_work[r] && (deficit_d[r] > 0)) begin
        deficit_d[r] = '0;
      end
      if (turn_end && (next_turn == RING_W'(r))) begin
        deficit_d[r] = deficit_d[r] + weight_of(regs_i.ring_weight[r]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
      for (int unsigned r = 0; r < NR; r++) begin
        deficit_q[r] <= '0;
      end
    end else begin
      deficit_q <= deficit_d;
      if (turn_end) begin
        turn_q <= next_turn;
      end
    end
  end

  // Descriptors in the job: prefetch depth, limited by what is posted, the wrap and room.
  always_comb begin : proc_issue_cnt
    issue_cnt = next_cnt_q[gnt_idx];
    if (room < RES_W'(issue_cnt)) begin
      issue_cnt = CNT_W'(room);
    end
  end

  // Lowest free job id.
  always_comb begin : proc_job_free
    job_free_any = 1'b0;
    job_free_id  = '0;
    for (int i = FETCH_JOBS - 1; i >= 0; i--) begin
      if (!job_busy_q[i]) begin
        job_free_any = 1'b1;
        job_free_id  = FETCH_JOB_BITS'(i);
      end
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
        if (issue && (gnt_idx == RING_W'(r))) begin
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
      req_q.ring <= gnt_idx;
      req_q.slot <= $bits(req_q.slot)'(job_free_id);
      req_q.count <= issue_cnt;
      req_q.addr <= next_addr_q[gnt_idx];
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

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < FETCH_JOBS; j++) begin
      if (issue && (job_free_id == FETCH_JOB_BITS'(j))) begin
        job_ring_q[j] <= gnt_idx;
        job_pos_q[j]  <= wp_q;
        job_idx_q[j]  <= head_q[gnt_idx];
      end else if (rsp_take && (rsp_job == FETCH_JOB_BITS'(j))) begin
        job_pos_q[j] <= pos_add(job_pos_q[j], CNT_W'(1));
        job_idx_q[j] <= job_idx_q[j] + IDX_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Staging FIFO: positions reserved at issue, filled by responses, read in order.
  // ---------------------------------------------------------------------------------------
  assign stage_pop = out_valid_q && stage_ready_i;
  assign rd_skip   = filled_q[rp_q] && drop_q[rp_q];
  assign rd_issue  = filled_q[rp_q] && !drop_q[rp_q] && (!out_valid_q || stage_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q    <= '0;
      drop_q      <= '0;
      wp_q        <= '0;
      rp_q        <= '0;
      res_q       <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (issue) begin
        wp_q <= pos_add(wp_q, issue_cnt);
      end
      if (rd_skip || rd_issue) begin
        rp_q <= pos_add(rp_q, CNT_W'(1));
      end
      // A position is filled by its response and freed when read or skipped; a response
      // never targets the position being read (it is reserved and not yet filled).
      for (int unsigned p = 0; p < SD; p++) begin
        if (rsp_take && (job_pos_q[rsp_job] == SP_W'(p))) begin
          filled_q[p] <= 1'b1;
          drop_q[p]   <= rsp_err;
        end else if ((rd_skip || rd_issue) && (rp_q == SP_W'(p))) begin
          filled_q[p] <= 1'b0;
        end
      end
      res_q <= res_q + (issue ? RES_W'(issue_cnt) : RES_W'(0)) -
               ((rd_skip || rd_issue) ? RES_W'(1) : RES_W'(0));
      if (rd_issue) begin
        out_valid_q <= 1'b1;
      end else if (stage_pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Reported head: the entry after the last descriptor that left the staging FIFO.
  assign rd_ring = pos_ring_q[rp_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rhead_q <= '0;
    end else if (rd_skip || rd_issue) begin
      rhead_q[rd_ring] <= (pos_idx_q[rp_q] + IDX_W'(1)) & ring_mask[rd_ring];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      pos_ring_q[job_pos_q[rsp_job]] <= job_ring_q[rsp_job];
      pos_idx_q[job_pos_q[rsp_job]]  <= job_idx_q[rsp_job];
    end
  end

  always_comb begin : proc_wr_entry
    wr_entry       = '0;
    wr_entry.index = job_idx_q[rsp_job];
    wr_entry.ring  = job_ring_q[rsp_job];
    wr_entry.desc  = desc_t'(rsp_i.data);
  end

  idn_ram_2p #(
      .DEPTH(SD),
      .WIDTH($bits(fe_stage_t))
  ) u_stage_ram (
      .clk_i    (clk_i),
      .wr_en_i  (rsp_take && !rsp_err),
      .wr_addr_i(job_pos_q[rsp_job]),
      .wr_data_i(wr_entry),
      .rd_en_i  (rd_issue),
      .rd_addr_i(rp_q),
      .rd_data_o(stage_o)
  );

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
  assert_issue_has_work :
  assert property (@(posedge clk_i) issue |-> has_work[gnt_idx]);
  assert_issue_with_allowance :
  assert property (@(posedge clk_i) issue |-> (allowance > 0));
  assert_overdraw_below_prefetch :
  assert property (@(posedge clk_i) allowance > -$signed(DEF_W'(PF)));
  assert_req_valid_held :
  assert property (@(posedge clk_i) (req_valid_o && !req_ready_i) |=> req_valid_o);
  assert_req_stable :
  assert property (@(posedge clk_i) (req_valid_o && !req_ready_i) |=> $stable(req_o));
  assert_issue_count_nonzero :
  assert property (@(posedge clk_i) issue |-> (issue_cnt != '0));
  assert_staging_no_overflow :
  assert property (@(posedge clk_i) issue |-> (RES_W'(issue_cnt) <= room));
  assert_response_to_busy_job :
  assert property (@(posedge clk_i) rsp_take |-> job_busy_q[rsp_job]);
  assert_response_to_free_position :
  assert property (@(posedge clk_i) rsp_take |-> !filled_q[job_pos_q[rsp_job]]);
  assert_stage_valid_held :
  assert property (@(posedge clk_i) (stage_valid_o && !stage_ready_i) |=> stage_valid_o);
`endif

endmodule
