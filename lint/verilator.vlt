`verilator_config
// Lint waivers for the RTL under `verilator --lint-only -Wall`. Each has its reason.

// Concurrent assertions use `disable iff (!rst_ni)`, which samples the asynchronous reset
// synchronously. The assertions are not synthesized; the flops themselves reset
// asynchronously only.
lint_off -rule SYNCASYNCNET

// The configuration functions of idn_cfg_pkg take the whole configuration struct and read
// only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/idn_cfg_pkg.sv"

// The packages define the encodings of the whole block (register offsets, status bits,
// opcode indices); each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

// lint/idn_elab_units.sv instantiates units with their ports open so that each body is
// linted with the top's parameters and types (the XOR unit, not yet in the top); the
// connections are checked where the units are instantiated.
lint_off -rule PINMISSING -file "*lint/idn_elab_units.sv"
