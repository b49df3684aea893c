# Clock tree hook of the OpenROAD flow

source [file join [file dirname [info script]] flow_hooks.tcl]

# Upsize the reset buffers
# Placement buffers the reset net for slew alone, with chains of the smallest buffer that take
# over 10 ns to cross a large die. Every buffer between rst_ni and the flops is given the drive
# of sg13g2_buf_8 before the clock tree is built, so that recovery has the margin that hold
# repair needs to delay the whole net by the clock tree's insertion delay.
proc mw_reset_buffers {} {
  set block [ord::get_db_block]
  set port [$block findBTerm rst_ni]
  if {$port eq "NULL"} {
    return {}
  }
  set nets [list [$port getNet]]
  set buffers {}
  while {[llength $nets] > 0} {
    set net [lindex $nets 0]
    set nets [lrange $nets 1 end]
    foreach iterm [$net getITerms] {
      set inst [$iterm getInst]
      if {[$iterm isInputSignal] && [string match sg13g2_buf_* [[$inst getMaster] getName]]} {
        lappend buffers $inst
        lappend nets [[$inst findITerm X] getNet]
      }
    }
  }
  return $buffers
}

set reset_buffers [mw_reset_buffers]
if {[llength $reset_buffers] > 0} {
  set strong [[ord::get_db] findMaster sg13g2_buf_8]
  foreach inst $reset_buffers {
    $inst swapMaster $strong
  }
  puts "cts_hooks: [llength $reset_buffers] reset buffers upsized to sg13g2_buf_8"
}
