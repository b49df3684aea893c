# Routed timing at the slow and fast corners

set top $::env(STA_TOP)
set results $::env(STA_RESULTS)
set report $::env(STA_REPORT)

# Load both corners, the routed netlist and its parasitics
define_corners slow fast
foreach lib $::env(STA_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(STA_FAST_LIBS) {
  read_liberty -corner fast $lib
}
read_verilog $results/6_final.v
link_design $top
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Summarize setup and hold per corner
set handle [open $report w]
foreach corner {slow fast} {
  set setup [format %.3f [worst_slack -max -corner $corner]]
  set hold [format %.3f [worst_slack -min -corner $corner]]
  set tns [format %.3f [total_negative_slack -max -corner $corner]]
  puts $handle "$corner setup_worst_slack_ns $setup hold_worst_slack_ns $hold setup_tns_ns $tns"
  report_checks -path_delay max -corner $corner -digits 3 > $report.$corner.paths
  report_checks -path_delay min -corner $corner -digits 3 >> $report.$corner.paths
}
close $handle
exit
