+incdir+rtl/xor
rtl/xor/idn_xor_pkg.sv
rtl/xor/idn_xor_rmw.sv
rtl/xor/idn_xor_tap.sv
rtl/xor/idn_xor_rbctx.sv
rtl/xor/idn_xor_ctrl.sv
rtl/xor/idn_xor_engine.sv
rtl/xor/idn_xor.sv
