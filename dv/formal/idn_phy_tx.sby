# Proof of the transmit credits of idn_phy_tx through dv/formal/idn_phy_tx_props.sv (see
# doc/formal.rst). Unbounded proofs by k-induction (smtbmc yices, depth 4) in the boot and
# datacenter configurations (8 credits each), every input free but the
# credit return (only for a held entry) and the guard's stop, flush and credit resync. The
# cover task (smtbmc, bounded) shows that the checked situations are reachable.
[tasks]
boot prove
datacenter prove
cover

[options]
prove: mode prove
prove: timeout 900
prove: depth 4
cover: mode cover
cover: depth 24
cover: timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
datacenter: read_slang -D FORMAL -D IDN_PROPS_DATACENTER -I . idn_cfg_pkg.sv idn_enc_pkg.sv idn_fifo_sync.sv idn_scrambler.sv idn_phy_tx_timing.sv idn_phy_tx.sv idn_phy_tx_props_pkg.sv idn_phy_tx_props.sv --top idn_phy_tx_props
boot: read_slang -D FORMAL -I . idn_cfg_pkg.sv idn_enc_pkg.sv idn_fifo_sync.sv idn_scrambler.sv idn_phy_tx_timing.sv idn_phy_tx.sv idn_phy_tx_props_pkg.sv idn_phy_tx_props.sv --top idn_phy_tx_props
cover: read_slang -D FORMAL -I . idn_cfg_pkg.sv idn_enc_pkg.sv idn_fifo_sync.sv idn_scrambler.sv idn_phy_tx_timing.sv idn_phy_tx.sv idn_phy_tx_props_pkg.sv idn_phy_tx_props.sv --top idn_phy_tx_props
prep -top idn_phy_tx_props

[files]
../../rtl/include/idn_typedef.svh
../../rtl/pkg/idn_cfg_pkg.sv
../../rtl/pkg/idn_enc_pkg.sv
../../rtl/common/idn_fifo_sync.sv
../../rtl/phy/idn_scrambler.sv
../../rtl/phy/idn_phy_tx_timing.sv
../../rtl/phy/idn_phy_tx.sv
idn_phy_tx_props_pkg.sv
idn_phy_tx_props.sv
