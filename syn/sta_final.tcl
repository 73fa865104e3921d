# Routed timing of one laid-out flow design (make pnr), run by the flow's `run` target after
# the final report: the final database (6_final.odb, clock tree built, propagated clocks)
# with the parasitics extracted by the final report (6_final.spef), at the slow (WC) and the
# fast (BC) corner, per clock. Unlike the post-synthesis reports, recovery and removal from
# the buffered reset nets are timed (path group asynchronous). Reports: syn/sta_reports.tcl.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

puts "IDN design $::env(DESIGN_NAME) routed"
set idn_time_resets 1
source [file join [file dirname [info script]] sta_reports.tcl]
