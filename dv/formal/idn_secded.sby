# Proof of the buffer words' SECDED code (idn_secded_enc, idn_secded_dec) through
# dv/formal/idn_secded_props.sv (see doc/formal.rst), combinational: for every data word
# and every flip position, in the boot word width (64 data bits, d64; the datacenter
# width is not proved, see doc/formal.rst). The cover task (smtbmc, bounded) shows that
# the checked cases are reachable.
[tasks]
d64 prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 2
cover: timeout 900

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
d64: read_slang -D FORMAL -G DATA_BITS=64 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv --top idn_secded_props
cover: read_slang -D FORMAL -G DATA_BITS=64 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv --top idn_secded_props
prep -top idn_secded_props

[files]
../../rtl/common/idn_secded_pkg.sv
../../rtl/common/idn_secded_enc.sv
../../rtl/common/idn_secded_dec.sv
idn_secded_props.sv
