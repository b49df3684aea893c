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
if {[info commands mw_repair_timing_helper] eq ""} {
  rename repair_timing_helper mw_repair_timing_helper
  proc repair_timing_helper {args} {
    mw_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
