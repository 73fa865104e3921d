# Proof of idn_sched_dieq through dv/formal/idn_sched_dieq_props.sv (argument in its header):
# the ageing counts never saturate, so the count's saturating branch is unreachable.
# Unbounded proof by k-induction (smtbmc yices, depth 3) in the boot configuration (eight
# entries, 16 tags, 1,024 blocks). The cover task (smtbmc, bounded) shows that a pair is
# picked past a program and that a count reaches two. SYNTHESIS is defined so that the
# unit's own concurrent assertions (run in the Verilator benches) are left out of the proof.
[tasks]
boot_kind prove kind
cover

[options]
kind: depth 3
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 16
cover: timeout 900

[engines]
kind: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . idn_cfg_pkg.sv idn_enc_pkg.sv idn_sched_cam.sv idn_sched_dieq.sv idn_sched_dieq_props.sv --top idn_sched_dieq_props
prep -top idn_sched_dieq_props

[files]
../../rtl/pkg/idn_cfg_pkg.sv
../../rtl/pkg/idn_enc_pkg.sv
../../rtl/include/idn_typedef.svh
../../rtl/sched/idn_sched_cam.sv
../../rtl/sched/idn_sched_dieq.sv
idn_sched_dieq_props.sv
