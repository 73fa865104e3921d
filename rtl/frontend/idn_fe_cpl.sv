// idn_fe_cpl: completion writer. Each cpl_t taken in is written as one 16-byte entry at
// cpl_base + 16 * tail through a DMA_CPL_WR job, with the phase bit of the current pass
// (1 on the first pass after reset, toggled every time the tail wraps). An entry is
// taken only while the queue has a free slot: the tail stops one entry short of
// regs_i.cpl_head, so an entry firmware has not consumed is never overwritten.
// cpl_written_o pulses once per entry whose write response is OKAY; an error response
// pulses err_cpl_o instead (the entry is lost). cpl_tail_o is the next slot to be written.
// Latency: the job leaves one cycle after the entry is taken. Throughput: one entry per
// cycle while the DMA accepts. Handshakes: valid/ready on both sides; responses (CPL_WR
// only) are always accepted. At most MAX_OUT writes wait for their responses.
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
    output logic                                                    idle_o
);

  import idn_enc_pkg::*;

  localparam int unsigned IDX_W = idn_cfg_pkg::RING_IDX_BITS;
  localparam int unsigned SIZE_W = IDX_W + 1;
  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);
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

  logic        [ IDX_W-1:0] tail_q;
  logic                     phase_q;
  logic        [SIZE_W-1:0] size;
  logic        [ IDX_W-1:0] tail_next;
  logic                     wrap;
  logic                     full;
  logic                     take;
  logic                     wr_valid_q;
  dma_wr_req_t              wr_q;
  cpl_t                     entry;
  logic        [ OUT_W-1:0] out_q;
  logic                     rsp_take;
  logic                     rsp_err;

  assign size       = SIZE_W'(1) << regs_i.cpl_size_log2;
  assign wrap       = (SIZE_W'(tail_q) + SIZE_W'(1)) == size;
  assign tail_next  = wrap ? '0 : tail_q + IDX_W'(1);
  assign full       = (tail_next == regs_i.cpl_head) || (32'(out_q) == MAX_OUT);
  assign take       = in_valid_i && in_ready_o;
  assign in_ready_o = !full && (!wr_valid_q || wr_ready_i);

  always_comb begin : proc_entry
    entry       = in_i;
    entry.phase = phase_q;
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
      if (take) begin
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
      wr_q.addr <= regs_i.cpl_base + (ADDR_W'(tail_q) << CPL_SHIFT);
      wr_q.data <= entry;
    end
  end

  assign rsp_take = rsp_valid_i && (rsp_i.kind == DMA_CPL_WR);
  assign rsp_err  = (rsp_i.resp == AXI_RESP_SLVERR) || (rsp_i.resp == AXI_RESP_DECERR);

  // Writes between acceptance and response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (take && !rsp_take) begin
      out_q <= out_q + 1'b1;
    end else if (rsp_take && !take) begin
      out_q <= out_q - 1'b1;
    end
  end

  assign wr_valid_o    = wr_valid_q;
  assign wr_o          = wr_q;
  assign cpl_tail_o    = tail_q;
  assign cpl_written_o = rsp_take && !rsp_err;
  assign err_cpl_o     = rsp_take && rsp_err;
  assign idle_o        = !wr_valid_q && (out_q == '0);

  // Fields of the shared register and response structs this unit does not read.
  logic unused_inputs;
  assign unused_inputs = ^{regs_i, rsp_i};

`ifndef SYNTHESIS
  default disable iff (!rst_ni);

  // Handshakes, queue bounds and invariants
  assert_wr_valid_held :
  assert property (@(posedge clk_i) (wr_valid_o && !wr_ready_i) |=> (wr_valid_o && $stable(wr_o)));
  assert_no_response_without_write :
  assert property (@(posedge clk_i) rsp_take |-> ((out_q != '0) || take));
  assert_outstanding_bounded :
  assert property (@(posedge clk_i) 32'(out_q) <= MAX_OUT);
`endif

endmodule
