# Proof of idn_credit_cnt through dv/formal/idn_credit_cnt_props.sv (see doc/formal.rst).
# Unbounded proof by k-induction (smtbmc, yices) with MAX 5 and INIT 3 (a count width that
# is not full), MAX 4 and INIT 4 (starts full), and MAX 7 and INIT 0 (starts empty, the
# count uses every code of its width). The cover task (smtbmc, bounded) shows that the
# checked situations are reachable.
[tasks]
max5_init3 prove
max4_init4 prove
max7_init0 prove
cover

[options]
prove: mode prove
prove: timeout 900
prove: depth 4
cover: mode cover
cover: depth 16
cover: timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
max5_init3: read_slang -D FORMAL -G MAX=5 -G INIT=3 idn_credit_cnt.sv idn_credit_cnt_props.sv --top idn_credit_cnt_props
max4_init4: read_slang -D FORMAL -G MAX=4 -G INIT=4 idn_credit_cnt.sv idn_credit_cnt_props.sv --top idn_credit_cnt_props
max7_init0: read_slang -D FORMAL -G MAX=7 -G INIT=0 idn_credit_cnt.sv idn_credit_cnt_props.sv --top idn_credit_cnt_props
cover: read_slang -D FORMAL -G MAX=5 -G INIT=3 idn_credit_cnt.sv idn_credit_cnt_props.sv --top idn_credit_cnt_props
prep -top idn_credit_cnt_props

[files]
../../rtl/common/idn_credit_cnt.sv
idn_credit_cnt_props.sv
