# Post-synthesis timing reports of one design, sourced by syn/sta_synth.tcl (the flow's
# database) and syn/sta_netlist.tcl (the netlist in OpenSTA): worst setup and hold path per
# clock at the slow (WC) and the fast (BC) corner, the worst register-to-register setup path
# at WC, worst slacks and total negative slack, the 20 worst WC setup endpoints. Without
# wire parasitics; only data pins are timed (recovery and removal wait for the placed
# design, whose reset nets are buffered). syn/sta_final.tcl sets idn_time_resets to time
# them on the routed design.
if {![info exists idn_time_resets]} {
  set sta_recovery_removal_checks_enabled 0
}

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
