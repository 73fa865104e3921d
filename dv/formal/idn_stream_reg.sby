# Proof of idn_stream_reg through dv/formal/idn_stream_reg_props.sv (see doc/formal.rst).
# Unbounded proof with abc pdr on 2-bit and 8-bit payloads. The cover task (smtbmc,
# bounded) shows that the checked situations are reachable.
[tasks]
data2 prove
data8 prove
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
data2: read_slang -D FORMAL -G DATA_W=2 idn_stream_reg.sv idn_stream_reg_props.sv --top idn_stream_reg_props
data8: read_slang -D FORMAL -G DATA_W=8 idn_stream_reg.sv idn_stream_reg_props.sv --top idn_stream_reg_props
cover: read_slang -D FORMAL -G DATA_W=2 idn_stream_reg.sv idn_stream_reg_props.sv --top idn_stream_reg_props
prep -top idn_stream_reg_props

[files]
../../rtl/common/idn_stream_reg.sv
idn_stream_reg_props.sv
