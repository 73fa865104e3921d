# Proof of idn_fe_tagtab through dv/formal/idn_fe_tagtab_props.sv (see doc/formal.rst).
# Unbounded proofs with abc pdr in the boot configuration reduced to 4 tags (t4) and with
# its 16 tags (t16). The cover task (smtbmc, bounded) shows that the checked situations
# are reachable. The t16 proof takes about 830 s on an unloaded core and more under a
# parallel CI run: its time limit is 2,400 s (a proof that reaches it fails the target).
[tasks]
t4 prove
t16 prove
cover

[options]
prove: mode prove
prove: timeout 2400
cover: mode cover
cover: depth 16
cover: timeout 900

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
t4: read_slang -D FORMAL -G NUM_TAGS=4 idn_cfg_pkg.sv idn_enc_pkg.sv idn_fe_pkg.sv idn_rr_arb.sv idn_stream_arb.sv idn_stream_reg.sv idn_ram_2clk.sv idn_ram_2p.sv idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_fe_tagtab.sv idn_fe_tagtab_props.sv --top idn_fe_tagtab_props
t16: read_slang -D FORMAL -G NUM_TAGS=16 idn_cfg_pkg.sv idn_enc_pkg.sv idn_fe_pkg.sv idn_rr_arb.sv idn_stream_arb.sv idn_stream_reg.sv idn_ram_2clk.sv idn_ram_2p.sv idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_fe_tagtab.sv idn_fe_tagtab_props.sv --top idn_fe_tagtab_props
cover: read_slang -D FORMAL -G NUM_TAGS=4 idn_cfg_pkg.sv idn_enc_pkg.sv idn_fe_pkg.sv idn_rr_arb.sv idn_stream_arb.sv idn_stream_reg.sv idn_ram_2clk.sv idn_ram_2p.sv idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_fe_tagtab.sv idn_fe_tagtab_props.sv --top idn_fe_tagtab_props
prep -top idn_fe_tagtab_props

[files]
../../rtl/pkg/idn_cfg_pkg.sv
../../rtl/pkg/idn_enc_pkg.sv
../../rtl/frontend/idn_fe_pkg.sv
../../rtl/common/idn_rr_arb.sv
../../rtl/common/idn_stream_arb.sv
../../rtl/common/idn_stream_reg.sv
../../rtl/common/idn_ram_2clk.sv
../../rtl/common/idn_ram_2p.sv
../../rtl/common/idn_secded_pkg.sv
../../rtl/common/idn_secded_enc.sv
../../rtl/common/idn_secded_dec.sv
../../rtl/frontend/idn_fe_tagtab.sv
idn_fe_tagtab_props.sv
