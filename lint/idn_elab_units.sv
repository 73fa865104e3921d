// idn_elab_units: one instance of each codec unit that idn_top instantiates once per lane
// or engine (the encoder and syndrome lane, the Chien engine, the key equation solver),
// with the parameters and types that idn_top gives them, for the elaboration check
// (syn/elab.tcl, make elab). The check of the whole top takes these units as black boxes
// and checks each unit's body once here; every instance of a unit has the same
// parameters, so one body stands for all of them. The ports are left open: the check of
// the top covers the connections. Configuration: idn_cfg_pkg::`IDN_ELAB_CFG (read_slang
// -D IDN_ELAB_CFG=CFG_BOOT or CFG_DATACENTER); IDN_ELAB_UNIT_ENCSYN, IDN_ELAB_UNIT_CHIEN or
// IDN_ELAB_UNIT_KES keeps only that unit (so the units are checked side by side), none of
// them keeps all three. IDN_ELAB_UNIT_XOR keeps only the XOR parity unit (rtl/xor, not yet
// in the top; read with rtl/xor/idn_xor.f). Not a design unit: no logic of its own.
`include "idn_typedef.svh"

`ifndef IDN_ELAB_CFG
`define IDN_ELAB_CFG CFG_DATACENTER
`endif
`ifndef IDN_ELAB_UNIT_ENCSYN
`ifndef IDN_ELAB_UNIT_CHIEN
`ifndef IDN_ELAB_UNIT_KES
`ifndef IDN_ELAB_UNIT_XOR
`define IDN_ELAB_UNIT_ENCSYN
`define IDN_ELAB_UNIT_CHIEN
`define IDN_ELAB_UNIT_KES
`endif
`endif
`endif
`endif

module idn_elab_units;
  localparam idn_cfg_pkg::idn_cfg_t CFG = idn_cfg_pkg::`IDN_ELAB_CFG;

  `IDN_TYPEDEF_CODEC(CFG)
`ifdef IDN_ELAB_UNIT_XOR
  `IDN_TYPEDEF_BUF(CFG)
  `IDN_TYPEDEF_XOR(CFG)
`endif

`ifdef IDN_ELAB_UNIT_ENCSYN
  idn_bch_encsyn #(
      .CFG  (CFG),
      .syn_t(syn_t)
  ) u_encsyn ();
`endif

`ifdef IDN_ELAB_UNIT_CHIEN
  idn_chien #(
      .CFG        (CFG),
      .loc_t      (loc_t),
      .chien_out_t(chien_out_t)
  ) u_chien ();
`endif

`ifdef IDN_ELAB_UNIT_KES
  idn_kes_ibm #(
      .CFG  (CFG),
      .syn_t(syn_t),
      .loc_t(loc_t)
  ) u_kes ();
`endif

`ifdef IDN_ELAB_UNIT_XOR
  idn_xor #(
      .CFG        (CFG),
      .xor_cmd_t  (xor_cmd_t),
      .xor_rsp_t  (xor_rsp_t),
      .buf_req_t  (buf_req_t),
      .buf_rsp_t  (buf_rsp_t),
      .codec_job_t(codec_job_t)
  ) u_xor ();
`endif

endmodule
