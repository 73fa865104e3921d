// idn_top_boot: Idaho-NFC in its boot configuration (idn_cfg_pkg::CFG_BOOT) with flat
// AXI4, APB4 and PHY ports. Wiring only; see idn_top_flat.
`include "idn_top_ports.svh"

module idn_top_boot
  import idn_cfg_pkg::*;
(
    `IDN_TOP_FLAT_PORTS(CFG_BOOT)
);

  idn_top_flat #(
      .CFG(CFG_BOOT)
  ) u_top_flat (
      // verilog_format: off
      `IDN_TOP_FLAT_CONNECT
      // verilog_format: on
  );

endmodule
