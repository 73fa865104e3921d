// idn_top_flat: idn_top with flat AXI4, APB4 and PHY ports for SoC integration and the
// synthesis flow. Pure wiring: struct ports of idn_top are packed from and unpacked to the
// flat signals; per-channel PHY fields are concatenated, channel 0 in the low bits.
// Latency: none added.
`include "idn_typedef.svh"
`include "idn_top_ports.svh"

module idn_top_flat #(
    parameter idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER
) (
    `IDN_TOP_FLAT_PORTS(CFG)
);

  localparam int unsigned NUM_CH = CFG.num_channels;
  localparam int unsigned DPC = CFG.dies_per_channel;
  localparam int unsigned BEATS = CFG.dq_beats;

  `IDN_TYPEDEF_AXI(CFG)
  `IDN_TYPEDEF_APB
  `IDN_TYPEDEF_PHY_IF(CFG)

  axi_req_t           axi_req;
  axi_rsp_t           axi_rsp;
  apb_req_t           apb_req;
  apb_rsp_t           apb_rsp;
  phy_tx_t            phy_tx  [NUM_CH];
  phy_rx_t            phy_rx  [NUM_CH];
  logic     [DPC-1:0] rb_n    [NUM_CH];

  idn_top #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .phy_tx_t (phy_tx_t),
      .phy_rx_t (phy_rx_t)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hclk_i         (hclk_i),
      .hrst_ni        (hrst_ni),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .irq_cpl_o      (irq_cpl_o),
      .irq_err_o      (irq_err_o),
      .phy_tx_valid_o (phy_tx_valid_o),
      .phy_tx_o       (phy_tx),
      .phy_tx_credit_i(phy_tx_credit_i),
      .phy_rx_i       (phy_rx),
      .phy_rb_n_i     (rb_n)
  );

  // AXI4 master.
  assign m_axi_awid       = axi_req.aw.id;
  assign m_axi_awaddr     = axi_req.aw.addr;
  assign m_axi_awlen      = axi_req.aw.len;
  assign m_axi_awsize     = axi_req.aw.size;
  assign m_axi_awburst    = axi_req.aw.burst;
  assign m_axi_awcache    = axi_req.aw.cache;
  assign m_axi_awprot     = axi_req.aw.prot;
  assign m_axi_awvalid    = axi_req.aw_valid;
  assign m_axi_wdata      = axi_req.w.data;
  assign m_axi_wstrb      = axi_req.w.strb;
  assign m_axi_wlast      = axi_req.w.last;
  assign m_axi_wvalid     = axi_req.w_valid;
  assign m_axi_bready     = axi_req.b_ready;
  assign m_axi_arid       = axi_req.ar.id;
  assign m_axi_araddr     = axi_req.ar.addr;
  assign m_axi_arlen      = axi_req.ar.len;
  assign m_axi_arsize     = axi_req.ar.size;
  assign m_axi_arburst    = axi_req.ar.burst;
  assign m_axi_arcache    = axi_req.ar.cache;
  assign m_axi_arprot     = axi_req.ar.prot;
  assign m_axi_arvalid    = axi_req.ar_valid;
  assign m_axi_rready     = axi_req.r_ready;
  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready  = m_axi_wready;
  assign axi_rsp.b.id     = m_axi_bid;
  assign axi_rsp.b.resp   = m_axi_bresp;
  assign axi_rsp.b_valid  = m_axi_bvalid;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r.id     = m_axi_rid;
  assign axi_rsp.r.data   = m_axi_rdata;
  assign axi_rsp.r.resp   = m_axi_rresp;
  assign axi_rsp.r.last   = m_axi_rlast;
  assign axi_rsp.r_valid  = m_axi_rvalid;

  // APB4 slave.
  assign apb_req.paddr    = s_apb_paddr;
  assign apb_req.pprot    = s_apb_pprot;
  assign apb_req.psel     = s_apb_psel;
  assign apb_req.penable  = s_apb_penable;
  assign apb_req.pwrite   = s_apb_pwrite;
  assign apb_req.pwdata   = s_apb_pwdata;
  assign apb_req.pstrb    = s_apb_pstrb;
  assign s_apb_prdata     = apb_rsp.prdata;
  assign s_apb_pready     = apb_rsp.pready;
  assign s_apb_pslverr    = apb_rsp.pslverr;

  // PHY interfaces, channel c in slice c.
  for (genvar c = 0; c < NUM_CH; c++) begin : gen_phy
    assign phy_ce_n_o[c*DPC+:DPC]       = phy_tx[c].ce_n;
    assign phy_cle_o[c]                 = phy_tx[c].cle;
    assign phy_ale_o[c]                 = phy_tx[c].ale;
    assign phy_we_o[c*BEATS+:BEATS]     = phy_tx[c].we;
    assign phy_re_o[c*BEATS+:BEATS]     = phy_tx[c].re;
    assign phy_dq_o[c*BEATS*8+:BEATS*8] = phy_tx[c].dq;
    assign phy_dq_oe_o[c]               = phy_tx[c].dq_oe;
    assign phy_dqs_gate_o[c]            = phy_tx[c].dqs_gate;
    assign phy_rx[c].valid              = phy_rx_valid_i[c*BEATS+:BEATS];
    assign phy_rx[c].dq                 = phy_rx_dq_i[c*BEATS*8+:BEATS*8];
    assign rb_n[c]                      = phy_rb_n_i[c*DPC+:DPC];
  end

endmodule
