# Proof of the buffer words' SECDED code (idn_secded_enc, idn_secded_dec) at the
# datacenter width (512 data bits, 11 check bits), in three parts through
# dv/formal/idn_secded_wide_props.sv (the formal proofs chapter, "idn_secded_wide"):
# lin_<k> the syndrome of one more flipped bit, for the positions 64k .. 64k+63 of the
# 523-bit word (free word); syn the decoder reads a word through its syndrome (free word);
# pat the error patterns of weight 0, 1 and 2 (free positions). All combinational.
[tasks]
lin_0 lin
lin_1 lin
lin_2 lin
lin_3 lin
lin_4 lin
lin_5 lin
lin_6 lin
lin_7 lin
lin_8 lin
syn
pat

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
lin_0: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=0 -G HI=64 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
lin_1: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=64 -G HI=128 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
lin_2: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=128 -G HI=192 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
lin_3: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=192 -G HI=256 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
lin_4: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=256 -G HI=320 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
lin_5: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=320 -G HI=384 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
lin_6: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=384 -G HI=448 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
lin_7: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=448 -G HI=512 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
lin_8: read_slang -D FORMAL -G DATA_BITS=512 -G PART=0 -G LO=512 -G HI=523 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
syn: read_slang -D FORMAL -G DATA_BITS=512 -G PART=1 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
pat: read_slang -D FORMAL -G DATA_BITS=512 -G PART=2 idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv idn_secded_wide_props.sv --top idn_secded_wide_props
prep -top idn_secded_wide_props

[files]
../../rtl/common/idn_secded_pkg.sv
../../rtl/common/idn_secded_enc.sv
../../rtl/common/idn_secded_dec.sv
idn_secded_props.sv
idn_secded_wide_props.sv
