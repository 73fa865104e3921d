# Proof of idn_fifo_sync through dv/formal/idn_fifo_sync_props.sv (see doc/formal.rst).
# Unbounded proof with abc pdr, at depth 4, at depth 3 (pointer wrap that is not a power of
# two) and at depth 1, on 2-bit entries, and at depth 8 on 4-bit entries. The cover task
# (smtbmc, bounded) shows that the assumptions leave the checked situations reachable.
[tasks]
depth4 prove
depth3 prove
depth1 prove
depth8_data4 prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 16
cover: timeout 900

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
depth4: read_slang -D FORMAL -G DEPTH=4 -G DATA_W=2 idn_fifo_sync.sv idn_fifo_sync_props.sv --top idn_fifo_sync_props
depth3: read_slang -D FORMAL -G DEPTH=3 -G DATA_W=2 idn_fifo_sync.sv idn_fifo_sync_props.sv --top idn_fifo_sync_props
depth1: read_slang -D FORMAL -G DEPTH=1 -G DATA_W=2 idn_fifo_sync.sv idn_fifo_sync_props.sv --top idn_fifo_sync_props
depth8_data4: read_slang -D FORMAL -G DEPTH=8 -G DATA_W=4 idn_fifo_sync.sv idn_fifo_sync_props.sv --top idn_fifo_sync_props
cover: read_slang -D FORMAL -G DEPTH=4 -G DATA_W=2 idn_fifo_sync.sv idn_fifo_sync_props.sv --top idn_fifo_sync_props
prep -top idn_fifo_sync_props

[files]
../../rtl/common/idn_fifo_sync.sv
idn_fifo_sync_props.sv
