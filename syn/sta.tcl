# Post-synthesis timing at the slow corner

set top $::env(STA_TOP)
set netlist $::env(STA_NETLIST)
set report $::env(STA_REPORT)

# Load libraries, netlist and constraints
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
foreach lef $::env(STA_LEFS) {
  read_lef $lef
}
read_verilog $netlist
link_design $top
read_sdc $::env(STA_SDC)
set raw_slack [worst_slack -max]

# Buffer high-fanout nets before timing
# Synthesis can leave a register driving a thousand pins unbuffered, which alone costs tens of
# nanoseconds. Placement repairs such nets first, so the same repair runs here on an unplaced
# floorplan without wire load.
initialize_floorplan -utilization 30 -core_space 20 -site CoreSite
set_dont_use $::env(STA_DONT_USE)
repair_design

# Report the worst paths in full
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 3 > $report.paths
set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] > 0} {
  report_checks -path_delay max -from $clock_pins -to [all_registers -data_pins] \
    -group_path_count 5 -fields {fanout cap slew} -digits 3 >> $report.paths
}
report_checks -path_delay min -group_path_count 1 -digits 3 >> $report.paths

# Describe one path end: slack, start, end and gate levels
proc describe {handle label ends} {
  if {[llength $ends] == 0} {
    puts $handle "$label none"
    return
  }
  set end [lindex $ends 0]
  set pins [lreverse [[$end path] pins]]

  # Skip the clock network up to the launching flop
  set first 0
  foreach pin $pins {
    if {[info exists ::clock_pin([get_full_name $pin])]} {
      set first [lsearch -exact $pins $pin]
      break
    }
  }
  set pins [lrange $pins $first end]
  set start [lindex $pins 0]
  set levels 0
  set buffers 0
  foreach pin $pins {
    if {![$pin is_top_level_port] && [get_property $pin direction] == "output"} {
      incr levels
      set cell [get_property [get_cells -of_objects $pin] ref_name]
      if {[string match "sg13g2_buf_*" $cell] || [string match "sg13g2_inv_*" $cell]} {
        incr buffers
      }
    }
  }
  # The launching flop's output is not a gate level
  if {![$start is_top_level_port]} {
    incr levels -1
  }
  set slack [format %.3f [expr {[$end slack] * 1e9}]]
  set finish [lindex $pins end]
  puts $handle "$label slack $slack start [get_full_name $start] end [get_full_name $finish] levels $levels buffers $buffers"
}

# Index the register clock pins
foreach pin $clock_pins {
  set ::clock_pin([get_full_name $pin]) 1
}

# Summarize setup and hold
set handle [open $report w]
puts $handle "unbuffered_worst_slack_ns [format %.3f $raw_slack]"
puts $handle "worst_slack_ns [format %.3f [worst_slack -max]]"
puts $handle "tns_ns [format %.3f [total_negative_slack -max]]"
set failing 0
foreach end [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
  incr failing
}
puts $handle "failing_endpoints $failing"
describe $handle worst_path [find_timing_paths -path_delay max -group_path_count 1]
# A purely combinational part has no register to register path
if {[llength $clock_pins] > 0} {
  describe $handle worst_reg2reg [find_timing_paths -path_delay max -group_path_count 1 \
    -from $clock_pins -to [all_registers -data_pins]]
} else {
  describe $handle worst_reg2reg {}
}
puts $handle "hold_worst_slack_ns [format %.3f [worst_slack -min]]"
close $handle
exit
