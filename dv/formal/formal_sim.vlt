`verilator_config
// Waivers for the benches of dv/formal under -Wall (formal.mk, target formal-sim). Each has
// its reason; lint/verilator.vlt is read too.

// The benches leave unconnected the outputs of the proof wrappers that they do not use to
// drive their stimulus (the properties inside the wrappers check them).
lint_off -rule PINCONNECTEMPTY -file "*dv/formal/tb_*.sv"

// The benches drive the asynchronous reset of the design from the same process as the
// other stimulus, and sample it in their event counters.
lint_off -rule SYNCASYNCNET -file "*dv/formal/tb_*.sv"

// The front end's package holds the source numbers and fetch constants of the whole front
// end; the tag table's bench uses only the ones the tag table reads.
lint_off -rule UNUSEDPARAM -file "*rtl/frontend/idn_fe_pkg.sv"
