// idn_phy_tx_props_pkg: the configuration and the PHY and buffer structs of the proof of
// idn_phy_tx's transmit credits (dv/formal/idn_phy_tx_props.sv) and of its bench, the boot
// configuration unless IDN_PROPS_DATACENTER is defined. Only types and constants.
`include "idn_typedef.svh"

package idn_phy_tx_props_pkg;
`ifdef IDN_PROPS_DATACENTER
  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_DATACENTER;
`else
  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::CFG_BOOT;
`endif
  `IDN_TYPEDEF_PHY(CFG)
  `IDN_TYPEDEF_BUF(CFG)
endpackage
