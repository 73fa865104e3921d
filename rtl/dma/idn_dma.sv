// idn_dma: AXI4 DMA master of Idaho-NFC in the core clock domain (idn_axi_cdc carries it
// to the host domain). Two independent engines share the bus: idn_dma_rd (DESC_RD and
// H2B jobs on AR/R, up to axi_max_reads bursts outstanding on IDs 0..axi_max_reads-1)
// and idn_dma_wr (B2H and CPL_WR jobs on AW/W/B, up to axi_max_writes bursts on IDs
// 0..axi_max_writes-1). Bursts are INCR, full width, at most 256 beats and never cross a
// 4 KiB boundary. An AXI error response does not stop an engine: the job completes with
// the worst response after all its bursts. Every transaction is timed from its address
// acceptance by the host (the host-side AR and AW handshake counts of idn_axi_cdc) to its
// last R beat or its B against regs_i.timeout_axi: one prescaler (idn_dma_presc) ticks
// every floor(timeout_axi / 8) + 1 cycles for both engines, whose per-ID counters
// (idn_dma_tmo) end a transaction after 9 ticks, between timeout_axi + 1 and about
// 1.125 * timeout_axi + 9 cycles; axi_timeout_o pulses once per timed-out transaction.
// Ready waits are timed by idn_axi_cdc at the host side; their reports pass through to
// axi_stall_o (AXI_STALL_AR, _AW, _W); a job that waits for a free ID past the bound ends
// as timed out (AXI_STALL_RID, _WID).
// Latency: AR or AW valid five cycles after the job handshake (CPL_WR: two cycles).
// Handshakes: valid/ready on every job, response and buffer port; AXI4 on the bus.
module idn_dma #(
    parameter  idn_cfg_pkg::idn_cfg_t CFG                = idn_cfg_pkg::CFG_DATACENTER,
    parameter  type                   axi_req_t          = logic,
    parameter  type                   axi_rsp_t          = logic,
    parameter  type                   dma_rd_req_t       = logic,
    parameter  type                   dma_rd_rsp_t       = logic,
    parameter  type                   dma_wr_req_t       = logic,
    parameter  type                   dma_wr_rsp_t       = logic,
    parameter  type                   buf_req_t          = logic,
    parameter  type                   buf_rsp_t          = logic,
    // Host-side handshake count width and host-side ready waits of idn_axi_cdc
    localparam int unsigned           AXI_ACC_BITS       = idn_cfg_pkg::dma_acc_bits(CFG),
    localparam int unsigned           AXI_CDC_STALL_BITS = 3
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
    // From idn_axi_cdc (core domain): host-side ready waits past timeout_axi (pulses, bit
    // order AXI_STALL_AR, _AW, _W), host-side AR, AW and last-W handshake counts (Gray,
    // synchronized)
    input  logic                   [         AXI_CDC_STALL_BITS-1:0] cdc_stall_i,
    input  logic                   [               AXI_ACC_BITS-1:0] cdc_ar_acc_i,
    input  logic                   [               AXI_ACC_BITS-1:0] cdc_aw_acc_i,
    input  logic                   [               AXI_ACC_BITS-1:0] cdc_w_acc_i,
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
  if (AXI_CDC_STALL_BITS != idn_enc_pkg::AXI_STALL_W + 1 || idn_enc_pkg::AXI_STALL_AR != 0 ||
      idn_enc_pkg::AXI_STALL_AW != 1) begin : gen_stall_bits_check
    $error("idn_dma: the bridge's ready waits must be AXI_STALL bits 0 (AR), 1 (AW), 2 (W)");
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
  localparam int unsigned TMO_BITS = $bits(regs_i.timeout_axi);
  // Time-out pulses of both engines not yet reported (every ID of both engines at most).
  localparam int unsigned PEND_BITS = $clog2(CFG.axi_max_reads + CFG.axi_max_writes + 1);

  axi_req_t                    rd_axi_req;
  axi_req_t                    wr_axi_req;
  logic                        tick_q;
  logic     [AXI_ACC_BITS-1:0] ar_acc_q;
  logic     [AXI_ACC_BITS-1:0] aw_acc_q;
  logic                        rd_tmo;
  logic                        wr_tmo;
  logic                        tmo_out;
  logic     [   PEND_BITS-1:0] tmo_pend_q;
  logic                        rd_id_stall;
  logic                        wr_id_stall;

  // ---------------------------------------------------------------------------------------
  // Time-out prescaler, shared by the two engines: one tick every
  // floor(timeout_axi / TMO_TICKS) + 1 cycles.
  // ---------------------------------------------------------------------------------------
  idn_dma_presc #(
      .TMO_BITS(TMO_BITS),
      .TICKS   (TMO_TICKS)
  ) u_presc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .timeout_i(regs_i.timeout_axi),
      .tick_o   (tick_q)
  );

  // ---------------------------------------------------------------------------------------
  // Host-side handshake counts: Gray to binary, registered. The synchronized Gray value is
  // one the host-side count held (one bit changes per handshake), so the binary count
  // never runs ahead of the host's handshakes; it lags them by the synchronizer and this
  // register, which only delays the start of a response time-out. A write is taken whole
  // once the host has its AW and its last W beat: W bursts follow AW order, so the writes
  // taken whole are counted by the one of the two counts that is behind (their difference
  // is within the write IDs, far less than half the count's range).
  // ---------------------------------------------------------------------------------------
  function automatic logic [AXI_ACC_BITS-1:0] gray_to_bin(input logic [AXI_ACC_BITS-1:0] g);
    logic [AXI_ACC_BITS-1:0] b;
    b[AXI_ACC_BITS-1] = g[AXI_ACC_BITS-1];
    for (int i = AXI_ACC_BITS - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

  function automatic logic [AXI_ACC_BITS-1:0] count_behind(input logic [AXI_ACC_BITS-1:0] a,
                                                           input logic [AXI_ACC_BITS-1:0] b);
    logic [AXI_ACC_BITS-1:0] lead;
    lead = a - b;
    return lead[AXI_ACC_BITS-1] ? a : b;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_acc_q <= '0;
      aw_acc_q <= '0;
    end else begin
      ar_acc_q <= gray_to_bin(cdc_ar_acc_i);
      aw_acc_q <= count_behind(gray_to_bin(cdc_aw_acc_i), gray_to_bin(cdc_w_acc_i));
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
  // Stall reports: the bridge's host-side ready waits (AXI keeps a valid until its
  // handshake, so a wait past the bound is only reported, once per wait) and the engines'
  // ID waits, registered.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_stall_o <= '0;
    end else begin
      axi_stall_o                             <= '0;
      axi_stall_o[idn_enc_pkg::AXI_STALL_AR]  <= cdc_stall_i[idn_enc_pkg::AXI_STALL_AR];
      axi_stall_o[idn_enc_pkg::AXI_STALL_AW]  <= cdc_stall_i[idn_enc_pkg::AXI_STALL_AW];
      axi_stall_o[idn_enc_pkg::AXI_STALL_W]   <= cdc_stall_i[idn_enc_pkg::AXI_STALL_W];
      axi_stall_o[idn_enc_pkg::AXI_STALL_RID] <= rd_id_stall;
      axi_stall_o[idn_enc_pkg::AXI_STALL_WID] <= wr_id_stall;
    end
  end

  // Only timeout_axi is read here.
  logic unused_regs;
  assign unused_regs = ^regs_i;

  idn_dma_rd #(
      .CFG         (CFG),
      .axi_req_t   (axi_req_t),
      .dma_rd_req_t(dma_rd_req_t),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .buf_req_t   (buf_req_t),
      .TMO_TICKS   (TMO_TICKS),
      .ACC_BITS    (AXI_ACC_BITS)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tmo_tick_i      (tick_q),
      .tmo_o           (rd_tmo),
      .ar_acc_i        (ar_acc_q),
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
      .TMO_TICKS   (TMO_TICKS),
      .ACC_BITS    (AXI_ACC_BITS)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tmo_tick_i      (tick_q),
      .tmo_o           (wr_tmo),
      .aw_acc_i        (aw_acc_q),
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
