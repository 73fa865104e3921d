`verilator_config
// Line and branch coverage of the test builds (make coverage): the RTL is measured, the
// benches are not. Every exclusion of RTL code is listed here with its reason; branches that
// end in $stop or $fatal (assertion failures) are left out by Verilator itself.

// Testbench code: classes, interfaces, checkers and bench tops are not the design.
coverage_off -file "*dv/*"
