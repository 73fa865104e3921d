# Yosys elaboration check of one configuration: reads the whole design with read_slang,
# elaborates it and fails on an unintended latch, a combinational loop, an undriven or a
# multiply driven net. Called by `make elab` with CONFIG set in the environment.
set config $::env(CONFIG)
set top idn_top_$config
yosys read_slang -D SYNTHESIS --keep-hierarchy --max-constexpr-steps 1000000000 \
  -f rtl/idn_$config.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean
# No latch anywhere: the clock-gate cell is not instantiated by the units.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat -top $top
