# Proof of idn_sched_cam through dv/formal/idn_sched_cam_props.sv (see doc/formal.rst).
# Unbounded proofs, two lookups: k-induction (smtbmc yices, depth 4) in the boot
# configuration (16 tags, 1,024 blocks), and abc pdr in the boot configuration reduced to
# 4 tags and 8 blocks (t4_b8) and to 8 tags and 4 blocks (t8_b4). The cover task (smtbmc,
# bounded) shows that the checked situations are reachable.
[tasks]
boot_kind prove kind
t4_b8 prove pdr
t8_b4 prove pdr
cover

[options]
kind: depth 4
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 8
cover: timeout 900

[engines]
kind: smtbmc yices
pdr: abc --keep-going pdr
cover: smtbmc yices

[script]
boot_kind: read_slang -D FORMAL -G NUM_TAGS=16 -G NUM_BLOCKS=1024 idn_cfg_pkg.sv idn_sched_cam.sv idn_sched_cam_props.sv --top idn_sched_cam_props
t4_b8: read_slang -D FORMAL -G NUM_TAGS=4 -G NUM_BLOCKS=8 idn_cfg_pkg.sv idn_sched_cam.sv idn_sched_cam_props.sv --top idn_sched_cam_props
t8_b4: read_slang -D FORMAL -G NUM_TAGS=8 -G NUM_BLOCKS=4 idn_cfg_pkg.sv idn_sched_cam.sv idn_sched_cam_props.sv --top idn_sched_cam_props
cover: read_slang -D FORMAL -G NUM_TAGS=4 -G NUM_BLOCKS=8 idn_cfg_pkg.sv idn_sched_cam.sv idn_sched_cam_props.sv --top idn_sched_cam_props
prep -top idn_sched_cam_props

[files]
../../rtl/pkg/idn_cfg_pkg.sv
../../rtl/sched/idn_sched_cam.sv
idn_sched_cam_props.sv
