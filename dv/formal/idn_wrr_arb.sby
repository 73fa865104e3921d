# Proof of idn_wrr_arb through dv/formal/idn_wrr_arb_props.sv (see doc/formal.rst).
# Unbounded proof with abc pdr for N = 3 requesters with 2-bit weights (free constants
# 0 to 3 per requester, fixed out of reset), N = 2 with 3-bit weights and N = 4 with 3-bit
# weights. The cover task (smtbmc, bounded) shows that the checked situations are reachable.
[tasks]
n3_w2 prove
n2_w3 prove
n4_w3 prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 20
cover: timeout 900

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
n3_w2: read_slang -D FORMAL -G N=3 -G WEIGHT_BITS=2 idn_wrr_arb.sv idn_wrr_arb_props.sv --top idn_wrr_arb_props
n2_w3: read_slang -D FORMAL -G N=2 -G WEIGHT_BITS=3 idn_wrr_arb.sv idn_wrr_arb_props.sv --top idn_wrr_arb_props
n4_w3: read_slang -D FORMAL -G N=4 -G WEIGHT_BITS=3 idn_wrr_arb.sv idn_wrr_arb_props.sv --top idn_wrr_arb_props
cover: read_slang -D FORMAL -G N=3 -G WEIGHT_BITS=2 idn_wrr_arb.sv idn_wrr_arb_props.sv --top idn_wrr_arb_props
prep -top idn_wrr_arb_props

[files]
../../rtl/common/idn_wrr_arb.sv
idn_wrr_arb_props.sv
