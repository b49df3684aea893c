# Time reset recovery and removal after placement

# Drop the pre-placement exception now that the reset net is buffered
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  puts "reset_timing: timing recovery and removal from rst_ni"
  unset_path_exceptions -from $reset_port -to [all_registers -async_pins]
}
