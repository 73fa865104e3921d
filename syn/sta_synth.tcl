# Post-synthesis timing of one flow design (make synth, make synth-units), run by the flow's
# `run` target: the synthesized netlist (1_synth.odb) with the design's SDC at the slow
# (WC) and the fast (BC) corner, without wire parasitics (nothing is placed yet). Before
# placement the reset nets are unbuffered, so only data pins are timed here; recovery and
# removal come with the placed design (make pnr). Reports: syn/sta_reports.tcl.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

puts "IDN design $::env(DESIGN_NAME)"
report_design_area
report_cell_usage
source [file join [file dirname [info script]] sta_reports.tcl]
