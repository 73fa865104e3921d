# Proof of the buffer manager's frame economy (idn_buf_credit) through
# dv/formal/idn_buf_credit_props.sv (see doc/formal.rst and doc/units/bufmgr.rst, "Frame
# credits"). Reduced model: the boot configuration (4 frames, 4 dies, read share 2, program
# pool 2, two program frames per die) with the front end and two channels (3 ports), and
# with the front end and one channel (2 ports); the free list is replaced by its contract
# (ABSTRACT, proved in idn_buf_freelist.sby): frames chosen freely among the free ones,
# granted whole one or two cycles after the pick. Unbounded proof with abc pdr of the
# properties but the cycle bounds on waits (WAITS=0), which the Verilator bench checks on
# the RTL free list. The cover task (smtbmc, bounded) shows that the checked situations are
# reachable: every frame held while a read asks, a two-frame read waiting on a full
# program pool, a two-frame grant, a program grant while reads hold frames.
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
boot_a3: read_slang -D FORMAL -G NUM_ALLOC=3 -G WAITS=0 -G ABSTRACT=1 idn_cfg_pkg.sv idn_fifo_sync.sv idn_rr_arb.sv idn_stream_arb.sv idn_buf_freelist.sv idn_buf_credit.sv idn_buf_credit_props.sv --top idn_buf_credit_props
boot_a2: read_slang -D FORMAL -G NUM_ALLOC=2 -G WAITS=0 -G ABSTRACT=1 idn_cfg_pkg.sv idn_fifo_sync.sv idn_rr_arb.sv idn_stream_arb.sv idn_buf_freelist.sv idn_buf_credit.sv idn_buf_credit_props.sv --top idn_buf_credit_props
cover: read_slang -D FORMAL -G NUM_ALLOC=3 -G WAITS=0 -G ABSTRACT=1 idn_cfg_pkg.sv idn_fifo_sync.sv idn_rr_arb.sv idn_stream_arb.sv idn_buf_freelist.sv idn_buf_credit.sv idn_buf_credit_props.sv --top idn_buf_credit_props
prep -top idn_buf_credit_props

[files]
../../rtl/pkg/idn_cfg_pkg.sv
../../rtl/common/idn_fifo_sync.sv
../../rtl/common/idn_rr_arb.sv
../../rtl/common/idn_stream_arb.sv
../../rtl/bufmgr/idn_buf_freelist.sv
../../rtl/bufmgr/idn_buf_credit.sv
idn_buf_credit_props.sv
