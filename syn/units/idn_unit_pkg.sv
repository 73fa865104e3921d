// idn_unit_pkg: configuration and inter-unit structs (idn_typedef.svh) of the unit-level
// synthesis wrappers of syn/units. The configuration is CFG_DATACENTER unless the flow
// defines IDN_UNIT_CFG (for example IDN_UNIT_CFG=CFG_BOOT). Flow settings only: no logic
// lives here.
`include "idn_typedef.svh"
`ifndef IDN_UNIT_CFG
`define IDN_UNIT_CFG CFG_DATACENTER
`endif

package idn_unit_pkg;

  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::`IDN_UNIT_CFG;

  `IDN_TYPEDEF_ALL(CFG)

endpackage
