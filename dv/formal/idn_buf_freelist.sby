# Proof of idn_buf_freelist through dv/formal/idn_buf_freelist_props.sv (see
# doc/formal.rst). Unbounded proof with abc pdr in the boot configuration (4 frames) with
# its 3 allocation and release ports, and with 2 ports. The cover task (smtbmc, bounded)
# shows that the checked situations are reachable.
[tasks]
boot_a3 prove
boot_a2 prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 24
cover: timeout 900

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
boot_a3: read_slang -D FORMAL -G NUM_ALLOC=3 idn_cfg_pkg.sv idn_fifo_sync.sv idn_rr_arb.sv idn_stream_arb.sv idn_buf_freelist.sv idn_buf_freelist_props.sv --top idn_buf_freelist_props
boot_a2: read_slang -D FORMAL -G NUM_ALLOC=2 idn_cfg_pkg.sv idn_fifo_sync.sv idn_rr_arb.sv idn_stream_arb.sv idn_buf_freelist.sv idn_buf_freelist_props.sv --top idn_buf_freelist_props
cover: read_slang -D FORMAL -G NUM_ALLOC=3 idn_cfg_pkg.sv idn_fifo_sync.sv idn_rr_arb.sv idn_stream_arb.sv idn_buf_freelist.sv idn_buf_freelist_props.sv --top idn_buf_freelist_props
prep -top idn_buf_freelist_props

[files]
../../rtl/pkg/idn_cfg_pkg.sv
../../rtl/common/idn_fifo_sync.sv
../../rtl/common/idn_rr_arb.sv
../../rtl/common/idn_stream_arb.sv
../../rtl/bufmgr/idn_buf_freelist.sv
idn_buf_freelist_props.sv
