# Proof of idn_rr_arb through dv/formal/idn_rr_arb_props.sv (see doc/formal.rst).
# Unbounded proof with abc pdr for N = 3, 4, 1 and 8 requesters. The cover task (smtbmc,
# bounded) shows that the checked situations are reachable.
[tasks]
n3 prove
n4 prove
n1 prove
n8 prove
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
n3: read_slang -D FORMAL -G N=3 idn_rr_arb.sv idn_rr_arb_props.sv --top idn_rr_arb_props
n4: read_slang -D FORMAL -G N=4 idn_rr_arb.sv idn_rr_arb_props.sv --top idn_rr_arb_props
n1: read_slang -D FORMAL -G N=1 idn_rr_arb.sv idn_rr_arb_props.sv --top idn_rr_arb_props
n8: read_slang -D FORMAL -G N=8 idn_rr_arb.sv idn_rr_arb_props.sv --top idn_rr_arb_props
cover: read_slang -D FORMAL -G N=3 idn_rr_arb.sv idn_rr_arb_props.sv --top idn_rr_arb_props
prep -top idn_rr_arb_props

[files]
../../rtl/common/idn_rr_arb.sv
idn_rr_arb_props.sv
