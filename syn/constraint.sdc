# Mealworm-FTL timing constraints

set clk_name clk_i
set clk_period 15.625
set io_fraction 0.3

# Core clock, 64 MHz
# A purely combinational part has no clock port, so its ports are timed against a virtual clock of
# the same period.
set clk_port [get_ports -quiet clk_i]
if {[llength $clk_port] > 0} {
  create_clock -name $clk_name -period $clk_period $clk_port
} else {
  create_clock -name $clk_name -period $clk_period
}

# Inputs and outputs
# Every port gets a separate max and min delay so that setup and hold are both checked at the
# boundary. The partner flop is assumed to spend 30% of the cycle on its side.
set data_inputs [all_inputs -no_clocks]
set io_delay [expr {$clk_period * $io_fraction}]
set_input_delay -max $io_delay -clock $clk_name $data_inputs
set_input_delay -min 0 -clock $clk_name $data_inputs
set_output_delay -max $io_delay -clock $clk_name [all_outputs]
set_output_delay -min 0 -clock $clk_name [all_outputs]

# Reset recovery and removal
# The reset net has no buffer tree before placement, so its asynchronous pins are left untimed
# until then. The place and route hooks remove this exception once the net is buffered.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port -to [all_registers -async_pins]
}
