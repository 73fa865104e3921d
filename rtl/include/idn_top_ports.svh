// idn_top_ports.svh: the flat port list of Idaho-NFC for SoC integration, for a module
// that has a `CFG` parameter (idn_top_flat) or a localparam of that name in the package
// scope of its configuration wrapper (idn_top_datacenter, idn_top_boot).
`ifndef IDN_TOP_PORTS_SVH
`define IDN_TOP_PORTS_SVH

`define IDN_TOP_FLAT_PORTS(C)                                                           \
  input  logic                                       clk_i,                             \
  input  logic                                       rst_ni,                            \
  input  logic                                       hclk_i,                            \
  input  logic                                       hrst_ni,                           \
  output logic [C.axi_id_bits-1:0]                   m_axi_awid,                        \
  output logic [C.axi_addr_bits-1:0]                 m_axi_awaddr,                      \
  output logic [7:0]                                 m_axi_awlen,                       \
  output logic [2:0]                                 m_axi_awsize,                      \
  output logic [1:0]                                 m_axi_awburst,                     \
  output logic [3:0]                                 m_axi_awcache,                     \
  output logic [2:0]                                 m_axi_awprot,                      \
  output logic                                       m_axi_awvalid,                     \
  input  logic                                       m_axi_awready,                     \
  output logic [C.axi_data_bits-1:0]                 m_axi_wdata,                       \
  output logic [C.axi_data_bits/8-1:0]               m_axi_wstrb,                       \
  output logic                                       m_axi_wlast,                       \
  output logic                                       m_axi_wvalid,                      \
  input  logic                                       m_axi_wready,                      \
  input  logic [C.axi_id_bits-1:0]                   m_axi_bid,                         \
  input  logic [1:0]                                 m_axi_bresp,                       \
  input  logic                                       m_axi_bvalid,                      \
  output logic                                       m_axi_bready,                      \
  output logic [C.axi_id_bits-1:0]                   m_axi_arid,                        \
  output logic [C.axi_addr_bits-1:0]                 m_axi_araddr,                      \
  output logic [7:0]                                 m_axi_arlen,                       \
  output logic [2:0]                                 m_axi_arsize,                      \
  output logic [1:0]                                 m_axi_arburst,                     \
  output logic [3:0]                                 m_axi_arcache,                     \
  output logic [2:0]                                 m_axi_arprot,                      \
  output logic                                       m_axi_arvalid,                     \
  input  logic                                       m_axi_arready,                     \
  input  logic [C.axi_id_bits-1:0]                   m_axi_rid,                         \
  input  logic [C.axi_data_bits-1:0]                 m_axi_rdata,                       \
  input  logic [1:0]                                 m_axi_rresp,                       \
  input  logic                                       m_axi_rlast,                       \
  input  logic                                       m_axi_rvalid,                      \
  output logic                                       m_axi_rready,                      \
  input  logic [idn_cfg_pkg::REG_ADDR_BITS-1:0]      s_apb_paddr,                       \
  input  logic [2:0]                                 s_apb_pprot,                       \
  input  logic                                       s_apb_psel,                        \
  input  logic                                       s_apb_penable,                     \
  input  logic                                       s_apb_pwrite,                      \
  input  logic [31:0]                                s_apb_pwdata,                      \
  input  logic [3:0]                                 s_apb_pstrb,                       \
  output logic [31:0]                                s_apb_prdata,                      \
  output logic                                       s_apb_pready,                      \
  output logic                                       s_apb_pslverr,                     \
  output logic                                       irq_cpl_o,                         \
  output logic                                       irq_err_o,                         \
  output logic [C.num_channels-1:0]                  phy_tx_valid_o,                    \
  input  logic [C.num_channels-1:0]                  phy_tx_credit_i,                   \
  output logic [C.num_channels*C.dies_per_channel-1:0] phy_ce_n_o,                      \
  output logic [C.num_channels-1:0]                  phy_cle_o,                         \
  output logic [C.num_channels-1:0]                  phy_ale_o,                         \
  output logic [C.num_channels*C.dq_beats-1:0]       phy_we_o,                          \
  output logic [C.num_channels*C.dq_beats-1:0]       phy_re_o,                          \
  output logic [C.num_channels*C.dq_beats*8-1:0]     phy_dq_o,                          \
  output logic [C.num_channels-1:0]                  phy_dq_oe_o,                       \
  output logic [C.num_channels-1:0]                  phy_dqs_gate_o,                    \
  input  logic [C.num_channels*C.dq_beats-1:0]       phy_rx_valid_i,                    \
  input  logic [C.num_channels*C.dq_beats*8-1:0]     phy_rx_dq_i,                       \
  input  logic [C.num_channels*C.dies_per_channel-1:0] phy_rb_n_i

`define IDN_TOP_FLAT_CONNECT                                                            \
  .clk_i, .rst_ni, .hclk_i, .hrst_ni,                                                   \
  .m_axi_awid, .m_axi_awaddr, .m_axi_awlen, .m_axi_awsize, .m_axi_awburst,              \
  .m_axi_awcache, .m_axi_awprot, .m_axi_awvalid, .m_axi_awready,                        \
  .m_axi_wdata, .m_axi_wstrb, .m_axi_wlast, .m_axi_wvalid, .m_axi_wready,               \
  .m_axi_bid, .m_axi_bresp, .m_axi_bvalid, .m_axi_bready,                               \
  .m_axi_arid, .m_axi_araddr, .m_axi_arlen, .m_axi_arsize, .m_axi_arburst,              \
  .m_axi_arcache, .m_axi_arprot, .m_axi_arvalid, .m_axi_arready,                        \
  .m_axi_rid, .m_axi_rdata, .m_axi_rresp, .m_axi_rlast, .m_axi_rvalid, .m_axi_rready,   \
  .s_apb_paddr, .s_apb_pprot, .s_apb_psel, .s_apb_penable, .s_apb_pwrite,               \
  .s_apb_pwdata, .s_apb_pstrb, .s_apb_prdata, .s_apb_pready, .s_apb_pslverr,            \
  .irq_cpl_o, .irq_err_o,                                                               \
  .phy_tx_valid_o, .phy_tx_credit_i, .phy_ce_n_o, .phy_cle_o, .phy_ale_o, .phy_we_o,    \
  .phy_re_o, .phy_dq_o, .phy_dq_oe_o, .phy_dqs_gate_o, .phy_rx_valid_i, .phy_rx_dq_i,   \
  .phy_rb_n_i

`endif
