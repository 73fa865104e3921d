// idn_phy_if: one channel of the digital NAND PHY interface (core clock). The block drives
// tx_valid and tx; the PHY model drives credit, rx and the R/B pins of the channel's dies,
// and credit_lost in a cycle whose credit it withheld as a fault (bench only).
interface idn_phy_if (
    input logic clk,
    input logic rst_n
);
  logic                                                      tx_valid;
  idn_dv_cfg_pkg::phy_tx_t                                   tx;
  logic                                                      credit;
  logic                                                      credit_lost;
  idn_dv_cfg_pkg::phy_rx_t                                   rx;
  logic                    [idn_dv_cfg_pkg::DIES_PER_CH-1:0] rb_n;
endinterface
