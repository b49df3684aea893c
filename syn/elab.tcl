# Elaboration check of the shipped build

yosys -import

set top [expr {[info exists ::env(ELAB_TOP)] ? $::env(ELAB_TOP) : "mw_top"}]
set flist [expr {[info exists ::env(ELAB_F)] ? $::env(ELAB_F) : "rtl/mw.f"}]
set build [expr {[info exists ::env(ELAB_BUILD)] ? $::env(ELAB_BUILD) : "build/elab"}]

# Read the design as it ships, assertions excluded
read_slang -D SYNTHESIS -f $flist --top $top
hierarchy -check -top $top
yosys proc

# Find undriven nets. The slang front end drives them from an x constant.
write_rtlil $build/elab.il
set handle [open $build/elab.il r]
set text [read $handle]
close $handle
set undriven [regexp -all -inline {cell \$buf \S+\n(?:[^\n]*\n)*?\s*connect \\A [0-9]+'x+\n\s*connect \\Y (\S+)} $text]
if {[llength $undriven] > 0} {
  foreach {match net} $undriven {
    puts "elab: undriven net $net"
  }
  error "elab: undriven nets found"
}
puts "elab: no undriven net"

# Fail on any latch
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
puts "elab: no latch"

# Fail on loops and multiply driven nets
opt_clean
check -assert
puts "elab: no combinational loop or multiply driven net"
