# Layout hooks of the OpenROAD flow

# Time reset recovery and removal once placement has buffered the reset net
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  puts "flow_hooks: timing recovery and removal from rst_ni"
  unset_path_exceptions -from $reset_port -to [all_registers -async_pins]
}

# Let hold repair insert as many buffers as it needs
# Every input port has a minimum delay of zero, and the clock reaches the flops and SRAM macros
# after the tree's insertion delay, so each input path needs its own delay cells. A small unit
# with wide ports needs more of them than the resizer's default limit of 20% of its instances.
# The first hold pass can stop short on the long input paths into the SRAM macros (mw_par kept
# -1.53 ns at the clock tree stage), and a further call of the same repair finishes them, so hold
# repair is called again, at most three times, while hold slack stays below its margin.
if {[info commands mw_repair_timing_helper] eq ""} {
  rename repair_timing_helper mw_repair_timing_helper
  proc repair_timing_helper {args} {
    mw_repair_timing_helper {*}$args -max_buffer_percent 100
    if {[lsearch -exact $args -setup] >= 0} {
      return
    }
    set margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0.0}]
    for {set pass 1} {$pass <= 3} {incr pass} {
      set hold_slack [worst_slack -min]
      if {$hold_slack >= $margin} {
        break
      }
      puts "flow_hooks: hold slack [format %.3f $hold_slack] ns, hold repair again"
      mw_repair_timing_helper -hold -max_buffer_percent 100
    }
  }
}
