// idn_unit_dma: synthesis wrapper of the AXI DMA master (idn_dma) and its AXI bridge into
// the host domain (idn_axi_cdc), connected as in idn_top, in the configuration of
// idn_unit_pkg. The DMA's job, response and buffer ports are in the core domain (clk_i);
// the AXI4 master port of the bridge (m_axi_req_o, m_axi_rsp_i) is in the host domain
// (hclk_i), as on the top, so idn.sdc times it against the host clock. Wiring only.
module idn_unit_dma
  import idn_unit_pkg::*;
(
    // Core clock and reset
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Host clock and reset
    input  logic                                                     hclk_i,
    input  logic                                                     hrst_ni,
    // Registers (timeout_axi) and the time-out report
    input  idn_enc_pkg::idn_regs_t                                   regs_i,
    output logic                                                     axi_timeout_o,
    output logic                   [idn_enc_pkg::AXI_STALL_BITS-1:0] axi_stall_o,
    // Read jobs (DESC_RD, H2B) and their responses
    input  logic                                                     rd_req_valid_i,
    output logic                                                     rd_req_ready_o,
    input  dma_rd_req_t                                              rd_req_i,
    output logic                                                     rd_rsp_valid_o,
    input  logic                                                     rd_rsp_ready_i,
    output dma_rd_rsp_t                                              rd_rsp_o,
    // Write jobs (B2H, CPL_WR) and their responses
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
    // AXI4 master, host domain
    output axi_req_t                                                 m_axi_req_o,
    input  axi_rsp_t                                                 m_axi_rsp_i
);

  // AXI4 between the DMA master and the bridge, core domain
  axi_req_t                                      axi_core_req;
  axi_rsp_t                                      axi_core_rsp;
  // From the bridge to the DMA, core domain: host-side ready waits past the time-out, and
  // host-side AR, AW and last-W handshake counts (Gray)
  logic     [        idn_enc_pkg::AXI_STALL_W:0] cdc_stall;
  logic     [idn_cfg_pkg::dma_acc_bits(CFG)-1:0] cdc_ar_acc;
  logic     [idn_cfg_pkg::dma_acc_bits(CFG)-1:0] cdc_aw_acc;
  logic     [idn_cfg_pkg::dma_acc_bits(CFG)-1:0] cdc_w_acc;

  idn_dma #(
      .CFG         (CFG),
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .dma_rd_req_t(dma_rd_req_t),
      .dma_rd_rsp_t(dma_rd_rsp_t),
      .dma_wr_req_t(dma_wr_req_t),
      .dma_wr_rsp_t(dma_wr_rsp_t),
      .buf_req_t   (buf_req_t),
      .buf_rsp_t   (buf_rsp_t)
  ) u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .regs_i          (regs_i),
      .axi_timeout_o   (axi_timeout_o),
      .axi_stall_o     (axi_stall_o),
      .cdc_stall_i     (cdc_stall),
      .cdc_ar_acc_i    (cdc_ar_acc),
      .cdc_aw_acc_i    (cdc_aw_acc),
      .cdc_w_acc_i     (cdc_w_acc),
      .rd_req_valid_i  (rd_req_valid_i),
      .rd_req_ready_o  (rd_req_ready_o),
      .rd_req_i        (rd_req_i),
      .rd_rsp_valid_o  (rd_rsp_valid_o),
      .rd_rsp_ready_i  (rd_rsp_ready_i),
      .rd_rsp_o        (rd_rsp_o),
      .wr_req_valid_i  (wr_req_valid_i),
      .wr_req_ready_o  (wr_req_ready_o),
      .wr_req_i        (wr_req_i),
      .wr_rsp_valid_o  (wr_rsp_valid_o),
      .wr_rsp_ready_i  (wr_rsp_ready_i),
      .wr_rsp_o        (wr_rsp_o),
      .cpl_rsp_valid_o (cpl_rsp_valid_o),
      .cpl_rsp_ready_i (cpl_rsp_ready_i),
      .cpl_rsp_o       (cpl_rsp_o),
      .bufw_req_valid_o(bufw_req_valid_o),
      .bufw_req_ready_i(bufw_req_ready_i),
      .bufw_req_o      (bufw_req_o),
      .bufr_req_valid_o(bufr_req_valid_o),
      .bufr_req_ready_i(bufr_req_ready_i),
      .bufr_req_o      (bufr_req_o),
      .bufr_rsp_valid_i(bufr_rsp_valid_i),
      .bufr_rsp_i      (bufr_rsp_i),
      .axi_req_o       (axi_core_req),
      .axi_rsp_i       (axi_core_rsp)
  );

  idn_axi_cdc #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .axi_ax_t (axi_ax_t),
      .axi_w_t  (axi_w_t),
      .axi_b_t  (axi_b_t),
      .axi_r_t  (axi_r_t)
  ) u_axi_cdc (
      .s_clk_i        (clk_i),
      .s_rst_ni       (rst_ni),
      .s_req_i        (axi_core_req),
      .s_rsp_o        (axi_core_rsp),
      .s_timeout_axi_i(regs_i.timeout_axi),
      .s_stall_o      (cdc_stall),
      .s_ar_acc_o     (cdc_ar_acc),
      .s_aw_acc_o     (cdc_aw_acc),
      .s_w_acc_o      (cdc_w_acc),
      .m_clk_i        (hclk_i),
      .m_rst_ni       (hrst_ni),
      .m_req_o        (m_axi_req_o),
      .m_rsp_i        (m_axi_rsp_i)
  );

endmodule
