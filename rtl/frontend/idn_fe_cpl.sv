// idn_fe_cpl: completion writer. Each cpl_t taken in is written as one 16-byte entry at
// cpl_base + 16 * tail through a DMA_CPL_WR job, with the phase bit of the current pass
// (1 on the first pass after reset, toggled every time the tail wraps). An entry is
// taken only while the queue has a free slot: the tail stops one entry short of
// regs_i.cpl_head, so an entry firmware has not consumed is never overwritten.
// Every entry stays in a copy buffer of MAX_OUT positions (slot mod MAX_OUT, carried in
// the job's slot field) until its write response; MAX_OUT is the DMA write engine's
// completion job entries (idn_cfg_pkg::dma_cpl_jobs, half the write IDs, at least two), so
// a completion write never waits for an entry held by a read data copy. An error response
// re-issues the write
// once, ahead of new entries; a second error freezes the ring: no entry is taken or
// written again, frozen_o is set, err_slot_o holds the slot and err_cpl_o pulses, so the
// ring never has a hole that firmware's phase-bit reaping would skip.
// cpl_written_o pulses once per entry whose write response is OKAY. cpl_tail_o is the
// next slot to be written.
// Latency: the job leaves one cycle after the entry is taken. Throughput: one entry per
// cycle while the DMA accepts. Handshakes: valid/ready on both sides; responses (CPL_WR
// only) are always accepted.
module idn_fe_cpl #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER,
    parameter type dma_wr_req_t = logic,
    parameter type dma_wr_rsp_t = logic
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Registers
    input  idn_enc_pkg::idn_regs_t                                  regs_i,
    // Completions in
    input  logic                                                    in_valid_i,
    output logic                                                    in_ready_o,
    input  idn_enc_pkg::cpl_t                                       in_i,
    // Completion writes to the DMA
    output logic                                                    wr_valid_o,
    input  logic                                                    wr_ready_i,
    output dma_wr_req_t                                             wr_o,
    // Write responses (DMA_CPL_WR only)
    input  logic                                                    rsp_valid_i,
    input  dma_wr_rsp_t                                             rsp_i,
    // Status
    output logic                   [idn_cfg_pkg::RING_IDX_BITS-1:0] cpl_tail_o,
    output logic                                                    cpl_written_o,
    output logic                                                    err_cpl_o,
    output logic                                                    frozen_o,
    output logic                   [idn_cfg_pkg::RING_IDX_BITS-1:0] err_slot_o,
    output logic                                                    idle_o
);

  import idn_enc_pkg::*;

  localparam int unsigned IDX_W = idn_cfg_pkg::RING_IDX_BITS;
  localparam int unsigned SIZE_W = IDX_W + 1;
  // Completion writes in flight: the DMA write engine's completion job entries.
  localparam int unsigned MAX_OUT = idn_cfg_pkg::dma_cpl_jobs(CFG);
  localparam int unsigned POS_W = $clog2(MAX_OUT);
  localparam int unsigned CPL_SHIFT = $clog2(idn_cfg_pkg::CPL_BYTES);
  localparam int unsigned ADDR_W = idn_cfg_pkg::HOST_ADDR_BITS;

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_fe_cpl: invalid configuration");
  end
  if ($bits(dma_wr_req_t) <= 1) begin : gen_req_check
    $error("idn_fe_cpl: dma_wr_req_t not overridden");
  end
  if ($bits(dma_wr_rsp_t) <= 1) begin : gen_rsp_check
    $error("idn_fe_cpl: dma_wr_rsp_t not overridden");
  end
  if ((MAX_OUT & (MAX_OUT - 1)) != 0) begin : gen_out_check
    $error("idn_fe_cpl: the copy position is the slot mod MAX_OUT, a power of two");
  end
  if (idn_cfg_pkg::slot_bits(CFG) < POS_W) begin : gen_pos_check
    $error("idn_fe_cpl: the job's slot field cannot carry the copy position");
  end

  typedef struct packed {
    logic [IDX_W-1:0] idx;
    cpl_t             entry;
  } copy_t;

  logic        [  IDX_W-1:0] tail_q;
  logic                      phase_q;
  logic        [ SIZE_W-1:0] size;
  logic        [  IDX_W-1:0] tail_next;
  logic                      wrap;
  logic                      full;
  logic                      take;
  logic                      load;
  logic                      wr_valid_q;
  dma_wr_req_t               wr_q;
  cpl_t                      entry;
  logic        [  POS_W-1:0] tail_pos;

  // Copy buffer: busy (write in flight), retried (second try in flight), retry pending.
  copy_t                     copy_q     [MAX_OUT];
  logic        [MAX_OUT-1:0] busy_q;
  logic        [MAX_OUT-1:0] retried_q;
  logic        [MAX_OUT-1:0] retry_q;
  logic        [MAX_OUT-1:0] retry_pick;
  logic                      retry_any;
  logic                      retry_load;
  copy_t                     retry_copy;
  logic                      frozen_q;
  logic        [  IDX_W-1:0] err_slot_q;

  logic                      rsp_take;
  logic                      rsp_err;
  logic        [  POS_W-1:0] rsp_pos;
  logic                      rsp_retry;
  logic                      rsp_freeze;

  assign size       = SIZE_W'(1) << regs_i.cpl_size_log2;
  assign wrap       = (SIZE_W'(tail_q) + SIZE_W'(1)) == size;
  assign tail_next  = wrap ? '0 : tail_q + IDX_W'(1);
  assign tail_pos   = POS_W'(tail_q);
  // The position of a slot is free once the write of the slot MAX_OUT earlier answered;
  // responses may come in any order, so each position has its own busy bit.
  assign full       = (tail_next == regs_i.cpl_head) || busy_q[tail_pos];
  assign load       = !wr_valid_q || wr_ready_i;
  assign retry_any  = (retry_q != '0);
  assign retry_load = retry_any && load && !frozen_q;
  assign in_ready_o = !full && load && !retry_any && !frozen_q;
  assign take       = in_valid_i && in_ready_o;

  always_comb begin : proc_entry
    entry       = in_i;
    entry.phase = phase_q;
  end

  // Lowest pending retry, as a one-hot select into an AND-OR multiplexer.
  assign retry_pick = retry_q & (~retry_q + 1'b1);

  always_comb begin : proc_retry_copy
    retry_copy = '0;
    for (int unsigned p = 0; p < MAX_OUT; p++) begin
      retry_copy = retry_copy | ({$bits(copy_t) {retry_pick[p]}} & copy_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q     <= '0;
      phase_q    <= 1'b1;
      wr_valid_q <= 1'b0;
    end else begin
      if (take) begin
        tail_q <= tail_next;
        if (wrap) begin
          phase_q <= !phase_q;
        end
      end
      if (take || retry_load) begin
        wr_valid_q <= 1'b1;
      end else if (wr_ready_i) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      wr_q      <= '0;
      wr_q.kind <= DMA_CPL_WR;
      wr_q.tag  <= $bits(wr_q.tag)'(in_i.tag);
      wr_q.slot <= $bits(wr_q.slot)'(tail_pos);
      wr_q.addr <= regs_i.cpl_base + (ADDR_W'(tail_q) << CPL_SHIFT);
      wr_q.data <= entry;
    end else if (retry_load) begin
      wr_q      <= '0;
      wr_q.kind <= DMA_CPL_WR;
      wr_q.tag  <= $bits(wr_q.tag)'(retry_copy.entry.tag);
      wr_q.slot <= $bits(wr_q.slot)'(POS_W'(retry_copy.idx));
      wr_q.addr <= regs_i.cpl_base + (ADDR_W'(retry_copy.idx) << CPL_SHIFT);
      wr_q.data <= retry_copy.entry;
    end
  end

  // Copy buffer data: written when an entry is taken, read for its retry.
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < MAX_OUT; p++) begin
      if (take && (tail_pos == POS_W'(p))) begin
        copy_q[p].idx   <= tail_q;
        copy_q[p].entry <= entry;
      end
    end
  end

  assign rsp_take   = rsp_valid_i && (rsp_i.kind == DMA_CPL_WR);
  assign rsp_err    = (rsp_i.resp == AXI_RESP_SLVERR) || (rsp_i.resp == AXI_RESP_DECERR);
  assign rsp_pos    = POS_W'(rsp_i.slot);
  assign rsp_retry  = rsp_take && rsp_err && !retried_q[rsp_pos];
  assign rsp_freeze = rsp_take && rsp_err && retried_q[rsp_pos] && !frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      retried_q <= '0;
      retry_q   <= '0;
    end else begin
      for (int unsigned p = 0; p < MAX_OUT; p++) begin
        if (take && (tail_pos == POS_W'(p))) begin
          busy_q[p]    <= 1'b1;
          retried_q[p] <= 1'b0;
        end else if (rsp_take && !rsp_err && (rsp_pos == POS_W'(p))) begin
          busy_q[p] <= 1'b0;
        end
        if (rsp_retry && (rsp_pos == POS_W'(p))) begin
          retry_q[p]   <= 1'b1;
          retried_q[p] <= 1'b1;
        end else if (retry_load && retry_pick[p]) begin
          retry_q[p] <= 1'b0;
        end
      end
    end
  end

  // Frozen until reset: the failing slot stays latched for the register file.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q   <= 1'b0;
      err_slot_q <= '0;
    end else if (rsp_freeze) begin
      frozen_q   <= 1'b1;
      err_slot_q <= copy_q[rsp_pos].idx;
    end
  end

  assign wr_valid_o    = wr_valid_q;
  assign wr_o          = wr_q;
  assign cpl_tail_o    = tail_q;
  assign cpl_written_o = rsp_take && !rsp_err;
  assign err_cpl_o     = rsp_freeze;
  assign frozen_o      = frozen_q;
  assign err_slot_o    = err_slot_q;
  assign idle_o        = !wr_valid_q && (busy_q == '0);

  // Fields of the shared register and response structs this unit does not read.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, rsp_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_wr_valid_held :
  assert property (@(posedge clk_i) (wr_valid_o && !wr_ready_i) |=> (wr_valid_o && $stable(wr_o)));
  assert_no_response_without_write :
  assert property (@(posedge clk_i) rsp_take |-> busy_q[rsp_pos]);
  assert_retry_only_of_busy_position :
  assert property (@(posedge clk_i) ((retry_q & ~busy_q) == '0));
  assert_retry_pick_onehot :
  assert property (@(posedge clk_i) $onehot0(retry_pick));
  assert_nothing_taken_when_frozen :
  assert property (@(posedge clk_i) frozen_q |-> !(take || retry_load));
`endif

endmodule
