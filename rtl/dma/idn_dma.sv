// idn_dma: AXI4 DMA master of Idaho-NFC in the core clock domain (idn_axi_cdc carries it
// to the host domain). Two independent engines share the bus: idn_dma_rd (DESC_RD and
// H2B jobs on AR/R, up to axi_max_reads bursts outstanding on IDs 0..axi_max_reads-1)
// and idn_dma_wr (B2H and CPL_WR jobs on AW/W/B, up to axi_max_writes bursts on IDs
// 0..axi_max_writes-1). Bursts are INCR, full width, at most 256 beats and never cross a
// 4 KiB boundary. An AXI error response does not stop an engine: the job completes with
// the worst response after all its bursts. Every transaction is timed from its address
// handshake to its last R beat or its B against regs_i.timeout_axi: one prescaler here
// ticks every floor(timeout_axi / 8) + 1 cycles for both engines, whose per-ID counters
// (idn_dma_tmo) end a transaction after 9 ticks, between timeout_axi + 1 and about
// 1.125 * timeout_axi + 9 cycles; axi_timeout_o pulses once per timed-out transaction.
// Ready waits on AR, AW and W (valid without ready at this port, the core side of
// idn_axi_cdc) are timed on the same ticks and reported once each past the bound
// (axi_stall_o, AXI_STALL bit order), never abandoned; a job that waits for a free ID past
// it ends as timed out (AXI_STALL_RID, _WID).
// Latency: AR or AW valid five cycles after the job handshake (CPL_WR: two cycles).
// Handshakes: valid/ready on every job, response and buffer port; AXI4 on the bus.
module idn_dma #(
    parameter idn_cfg_pkg::idn_cfg_t CFG          = idn_cfg_pkg::CFG_DATACENTER,
    parameter type                   axi_req_t    = logic,
    parameter type                   axi_rsp_t    = logic,
    parameter type                   dma_rd_req_t = logic,
    parameter type                   dma_rd_rsp_t = logic,
    parameter type                   dma_wr_req_t = logic,
    parameter type                   dma_wr_rsp_t = logic,
    parameter type                   buf_req_t    = logic,
    parameter type                   buf_rsp_t    = logic
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Registers (timeout_axi) and the time-out report (REG_STAT_AXI_TIMEOUT,
    // ERR_AXI_TIMEOUT), one pulse per transaction that timed out
    input  idn_enc_pkg::idn_regs_t                                   regs_i,
    output logic                                                     axi_timeout_o,
    // Ready waits and ID waits past timeout_axi (REG_AXI_STALL, ERR_AXI_STALL), one pulse per
    // wait, AXI_STALL bit order
    output logic                   [idn_enc_pkg::AXI_STALL_BITS-1:0] axi_stall_o,
    // Read jobs (DESC_RD, H2B) and their responses
    input  logic                                                     rd_req_valid_i,
    output logic                                                     rd_req_ready_o,
    input  dma_rd_req_t                                              rd_req_i,
    output logic                                                     rd_rsp_valid_o,
    input  logic                                                     rd_rsp_ready_i,
    output dma_rd_rsp_t                                              rd_rsp_o,
    // Write jobs (B2H, CPL_WR) and their responses: B2H on wr_rsp, CPL_WR on cpl_rsp
    input  logic                                                     wr_req_valid_i,
    output logic                                                     wr_req_ready_o,
    input  dma_wr_req_t                                              wr_req_i,
    output logic                                                     wr_rsp_valid_o,
    input  logic                                                     wr_rsp_ready_i,
    output dma_wr_rsp_t                                              wr_rsp_o,
    output logic                                                     cpl_rsp_valid_o,
    input  logic                                                     cpl_rsp_ready_i,
    output dma_wr_rsp_t                                              cpl_rsp_o,
    // Buffer write port (H2B)
    output logic                                                     bufw_req_valid_o,
    input  logic                                                     bufw_req_ready_i,
    output buf_req_t                                                 bufw_req_o,
    // Buffer read port (B2H)
    output logic                                                     bufr_req_valid_o,
    input  logic                                                     bufr_req_ready_i,
    output buf_req_t                                                 bufr_req_o,
    input  logic                                                     bufr_rsp_valid_i,
    input  buf_rsp_t                                                 bufr_rsp_i,
    // AXI4 master, core domain
    output axi_req_t                                                 axi_req_o,
    input  axi_rsp_t                                                 axi_rsp_i
);

  if (!idn_cfg_pkg::cfg_valid(CFG)) begin : gen_cfg_check
    $error("idn_dma: invalid configuration");
  end
  if ($bits(
          axi_req_t
      ) <= 1 || $bits(
          axi_rsp_t
      ) <= 1 || $bits(
          dma_rd_req_t
      ) <= 1 || $bits(
          dma_rd_rsp_t
      ) <= 1 || $bits(
          dma_wr_req_t
      ) <= 1 || $bits(
          dma_wr_rsp_t
      ) <= 1 || $bits(
          buf_req_t
      ) <= 1 || $bits(
          buf_rsp_t
      ) <= 1) begin : gen_type_check
    $error("idn_dma: every struct type parameter must be overridden");
  end

  // Prescaler ticks per time-out: the per-ID counters need four bits.
  localparam int unsigned TMO_TICKS = 8;
  localparam int unsigned TMO_SHIFT = $clog2(TMO_TICKS);
  localparam int unsigned PRE_BITS = $bits(regs_i.timeout_axi) - TMO_SHIFT;
  // Ready waits timed here, in this order.
  localparam int unsigned RW_AR = 0;
  localparam int unsigned RW_AW = 1;
  localparam int unsigned RW_W = 2;
  localparam int unsigned NUM_RW = 3;
  // Time-out pulses of both engines not yet reported (every ID of both engines at most).
  localparam int unsigned PEND_BITS = $clog2(CFG.axi_max_reads + CFG.axi_max_writes + 1);

  axi_req_t                 rd_axi_req;
  axi_req_t                 wr_axi_req;
  logic     [ PRE_BITS-1:0] pre_q;
  logic     [ PRE_BITS-1:0] pre_load;
  logic                     tick_q;
  logic                     rd_tmo;
  logic                     wr_tmo;
  logic                     tmo_out;
  logic     [PEND_BITS-1:0] tmo_pend_q;
  logic                     rd_id_stall;
  logic                     wr_id_stall;
  logic     [   NUM_RW-1:0] ready_wait;
  logic     [   NUM_RW-1:0] ready_stall;
  logic     [   NUM_RW-1:0] ready_expired;

  // ---------------------------------------------------------------------------------------
  // Time-out prescaler, shared by the two engines: one tick every
  // floor(timeout_axi / TMO_TICKS) + 1 cycles. A shorter timeout_axi takes effect at once
  // (the count is cut to the new period), a longer one at the next tick.
  // ---------------------------------------------------------------------------------------
  assign pre_load = PRE_BITS'(regs_i.timeout_axi >> TMO_SHIFT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q  <= '0;
      tick_q <= 1'b0;
    end else begin
      tick_q <= (pre_q == '0);
      if ((pre_q == '0) || (pre_q > pre_load)) begin
        pre_q <= pre_load;
      end else begin
        pre_q <= pre_q - 1'b1;
      end
    end
  end

  // Both engines may time out a transaction in the same cycle: the second pulse follows.
  // The pulse is registered, so that no path runs from a port through the engines'
  // time-out decision to axi_timeout_o.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_pend_q    <= '0;
      axi_timeout_o <= 1'b0;
    end else begin
      tmo_pend_q    <= tmo_pend_q + PEND_BITS'(rd_tmo) + PEND_BITS'(wr_tmo) - PEND_BITS'(tmo_out);
      axi_timeout_o <= tmo_out;
    end
  end

  assign tmo_out = rd_tmo || wr_tmo || (tmo_pend_q != '0);

  // ---------------------------------------------------------------------------------------
  // Ready waits: AXI keeps a valid until its handshake, so a wait past the bound is only
  // reported (once per wait: the timer saturates until the handshake clears it). A W wait
  // is per beat. The report is registered, like the ID-wait pulses of the engines.
  // ---------------------------------------------------------------------------------------
  assign ready_wait[RW_AR] = axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
  assign ready_wait[RW_AW] = axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
  assign ready_wait[RW_W] = axi_req_o.w_valid && !axi_rsp_i.w_ready;

  idn_dma_wait #(
      .NUM  (NUM_RW),
      .TICKS(TMO_TICKS)
  ) u_ready_waits (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tick_i     (tick_q),
      .wait_i     (ready_wait),
      .clr_i      ('0),
      .exp_o      (ready_expired),
      .exp_pulse_o(ready_stall)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_stall_o <= '0;
    end else begin
      axi_stall_o                             <= '0;
      axi_stall_o[idn_enc_pkg::AXI_STALL_AR]  <= ready_stall[RW_AR];
      axi_stall_o[idn_enc_pkg::AXI_STALL_AW]  <= ready_stall[RW_AW];
      axi_stall_o[idn_enc_pkg::AXI_STALL_W]   <= ready_stall[RW_W];
      axi_stall_o[idn_enc_pkg::AXI_STALL_RID] <= rd_id_stall;
      axi_stall_o[idn_enc_pkg::AXI_STALL_WID] <= wr_id_stall;
    end
  end

  // Only timeout_axi is read here; a ready wait is reported by its pulse.
  logic unused_regs;
  assign unused_regs = ^{regs_i, ready_expired};

  idn_dma_rd #(
      .CFG         (CFG),
      .axi_req_t   (axi_req_t),
      .dma_rd_req_t(dma_rd_req_t),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .buf_req_t   (buf_req_t),
      .TMO_TICKS   (TMO_TICKS)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tmo_tick_i      (tick_q),
      .tmo_o           (rd_tmo),
      .id_stall_o      (rd_id_stall),
      .req_valid_i     (rd_req_valid_i),
      .req_ready_o     (rd_req_ready_o),
      .req_i           (rd_req_i),
      .rsp_valid_o     (rd_rsp_valid_o),
      .rsp_ready_i     (rd_rsp_ready_i),
      .rsp_o           (rd_rsp_o),
      .bufw_req_valid_o(bufw_req_valid_o),
      .bufw_req_ready_i(bufw_req_ready_i),
      .bufw_req_o      (bufw_req_o),
      .axi_req_o       (rd_axi_req),
      .ar_ready_i      (axi_rsp_i.ar_ready),
      .r_valid_i       (axi_rsp_i.r_valid),
      .r_id_i          (axi_rsp_i.r.id),
      .r_data_i        (axi_rsp_i.r.data),
      .r_resp_i        (axi_rsp_i.r.resp),
      .r_last_i        (axi_rsp_i.r.last)
  );

  idn_dma_wr #(
      .CFG         (CFG),
      .axi_req_t   (axi_req_t),
      .dma_wr_req_t(dma_wr_req_t),
      .dma_wr_rsp_t(dma_wr_rsp_t),
      .buf_req_t   (buf_req_t),
      .buf_rsp_t   (buf_rsp_t),
      .TMO_TICKS   (TMO_TICKS)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tmo_tick_i      (tick_q),
      .tmo_o           (wr_tmo),
      .id_stall_o      (wr_id_stall),
      .req_valid_i     (wr_req_valid_i),
      .req_ready_o     (wr_req_ready_o),
      .req_i           (wr_req_i),
      .rsp_valid_o     (wr_rsp_valid_o),
      .rsp_ready_i     (wr_rsp_ready_i),
      .rsp_o           (wr_rsp_o),
      .cpl_rsp_valid_o (cpl_rsp_valid_o),
      .cpl_rsp_ready_i (cpl_rsp_ready_i),
      .cpl_rsp_o       (cpl_rsp_o),
      .bufr_req_valid_o(bufr_req_valid_o),
      .bufr_req_ready_i(bufr_req_ready_i),
      .bufr_req_o      (bufr_req_o),
      .bufr_rsp_valid_i(bufr_rsp_valid_i),
      .bufr_rsp_i      (bufr_rsp_i),
      .axi_req_o       (wr_axi_req),
      .aw_ready_i      (axi_rsp_i.aw_ready),
      .w_ready_i       (axi_rsp_i.w_ready),
      .b_valid_i       (axi_rsp_i.b_valid),
      .b_id_i          (axi_rsp_i.b.id),
      .b_resp_i        (axi_rsp_i.b.resp)
  );

  // Each engine drives only its own channels and leaves the other fields zero.
  assign axi_req_o = rd_axi_req | wr_axi_req;

`ifndef SYNTHESIS
  default disable iff (!rst_ni); assert_read_engine_leaves_write_channels_zero :
  assert property (@(posedge clk_i)
    !rd_axi_req.aw_valid && !rd_axi_req.w_valid && !rd_axi_req.b_ready);
  assert_write_engine_leaves_read_channels_zero :
  assert property (@(posedge clk_i) !wr_axi_req.ar_valid && !wr_axi_req.r_ready);
  assert_timeout_pulses_within_ids :
  assert property (@(posedge clk_i) 32'(tmo_pend_q) < CFG.axi_max_reads + CFG.axi_max_writes);
`endif

endmodule
