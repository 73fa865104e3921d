// Cells and packages that the XOR parity unit (rtl/xor/idn_xor.f) uses, for its lint and
// elaboration on its own (make lint, make elab) until it is instantiated in the top.
+incdir+rtl/include
rtl/pkg/idn_cfg_pkg.sv
rtl/pkg/idn_enc_pkg.sv
rtl/common/idn_ram_asap7_pkg.sv
rtl/common/idn_ram_2clk.sv
rtl/common/idn_ram_2p.sv
rtl/common/idn_ram_2p_asap7.sv
rtl/common/idn_ram_2p_asap7_macro.sv
rtl/common/idn_fifo_sync.sv
rtl/common/idn_rr_arb.sv
rtl/common/idn_stream_arb.sv
