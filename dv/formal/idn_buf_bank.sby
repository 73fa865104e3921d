# Proof of idn_buf_bank through dv/formal/idn_buf_bank_props.sv (see doc/formal.rst).
# Unbounded proof with abc pdr in the boot configuration's data width (64 bits) with
# 3 ports and 2 rows (p3_r2) and 2 ports and 4 rows (p2_r4); the read property is on the
# stored word with its check bits, and idn_secded.sby proves the decoder of such a word.
# The cover task (smtbmc, bounded) shows that the checked situations are reachable.
[tasks]
p3_r2 prove
p2_r4 prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 12
cover: timeout 900

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
p3_r2: read_slang -D FORMAL -G NUM_PORTS=3 -G ROWS=2 idn_cfg_pkg.sv idn_rr_arb.sv idn_ram_1p.sv idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_buf_bank.sv idn_buf_bank_props.sv --top idn_buf_bank_props
p2_r4: read_slang -D FORMAL -G NUM_PORTS=2 -G ROWS=4 idn_cfg_pkg.sv idn_rr_arb.sv idn_ram_1p.sv idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_buf_bank.sv idn_buf_bank_props.sv --top idn_buf_bank_props
cover: read_slang -D FORMAL -G NUM_PORTS=3 -G ROWS=2 idn_cfg_pkg.sv idn_rr_arb.sv idn_ram_1p.sv idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_buf_bank.sv idn_buf_bank_props.sv --top idn_buf_bank_props
prep -top idn_buf_bank_props

[files]
../../rtl/pkg/idn_cfg_pkg.sv
../../rtl/common/idn_rr_arb.sv
../../rtl/common/idn_ram_1p.sv
../../rtl/common/idn_secded_pkg.sv
../../rtl/common/idn_secded_enc.sv
../../rtl/common/idn_secded_dec.sv
../../rtl/bufmgr/idn_buf_bank.sv
idn_buf_bank_props.sv
