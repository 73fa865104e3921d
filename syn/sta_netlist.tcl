# Post-synthesis timing of a synthesized netlist in OpenSTA, for a design that the flow's
# database cannot hold: the codec's own logic (make synth-unit-codec), whose black boxes
# have no LEF view. Environment: IDN_NETLIST (the flow's 1_2_yosys.v), IDN_TOP, IDN_SDC
# (syn/idn.sdc), IDN_WC_LIBS and IDN_BC_LIBS (the flow's WC_LIB_FILES and BC_LIB_FILES).
# OpenSTA links each black box as a cell without timing arcs or pin directions, so no path
# is timed into or out of one; the black boxes are timed in their own runs. Reports:
# syn/sta_reports.tcl.
define_corners WC BC
foreach lib $::env(IDN_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(IDN_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(IDN_NETLIST)
link_design $::env(IDN_TOP)
read_sdc $::env(IDN_SDC)

puts "IDN design $::env(IDN_TOP)"
source [file join [file dirname [info script]] sta_reports.tcl]
