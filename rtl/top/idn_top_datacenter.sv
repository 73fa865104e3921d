// idn_top_datacenter: Idaho-NFC in its datacenter configuration (idn_cfg_pkg::CFG_DATACENTER) with flat
// AXI4, APB4 and PHY ports. Wiring only; see idn_top_flat.
`include "idn_top_ports.svh"

module idn_top_datacenter
  import idn_cfg_pkg::*;
(
    `IDN_TOP_FLAT_PORTS(CFG_DATACENTER)
);

  idn_top_flat #(
      .CFG(CFG_DATACENTER)
  ) u_top_flat (
      // verilog_format: off
      `IDN_TOP_FLAT_CONNECT
      // verilog_format: on
  );

endmodule
