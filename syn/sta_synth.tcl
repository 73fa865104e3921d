# Post-synthesis timing of one flow design (make synth, make synth-units), run by the flow's
# `run` target: the synthesized netlist (1_synth.odb) with the design's SDC at the slow
# (WC) and the fast (BC) corner, without wire parasitics (nothing is placed yet). Before
# placement the reset nets are unbuffered, so only data pins are timed here; recovery and
# removal come with the placed design (make pnr).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0

puts "IDN design $::env(DESIGN_NAME)"
report_design_area
report_cell_usage
foreach corner {WC BC} {
  puts "IDN corner $corner: worst setup path per clock"
  report_checks -path_delay max -corner $corner -group_path_count 1 -fields {fanout} \
    -digits 1
  puts "IDN corner $corner: worst hold path per clock"
  report_checks -path_delay min -corner $corner -group_path_count 1 -digits 1
}
puts "IDN corner WC: worst register-to-register setup path"
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -fields {fanout} -digits 1
puts "IDN both corners: worst setup and hold slack, total negative slack"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
puts "IDN WC setup endpoints, 20 worst"
report_checks -path_delay max -corner WC -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1
