# Corner timing and routed nets of the finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Take the worst setup and hold slack of each corner
set faults {}
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "pnr: corner %s, worst setup slack %.1f ps, worst hold slack %.1f ps" $corner $setup $hold]
  if {$setup < 0} {
    lappend faults [format "%s setup %.1f ps" $corner $setup]
  }
  if {$hold < 0} {
    lappend faults [format "%s hold %.1f ps" $corner $hold]
  }
}
if {[llength $faults] == 0} {
  puts "TEST pnr.corners PASS"
} else {
  puts "TEST pnr.corners FAIL negative slack: [join $faults {, }]"
}

# Count signal nets that join two or more pins but carry no wire
set joined 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr joined
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts "pnr: $joined signal nets, [llength $unrouted] without a wire"
if {[llength $unrouted] == 0} {
  puts "TEST pnr.nets PASS"
} else {
  puts "TEST pnr.nets FAIL unrouted: [join [lrange $unrouted 0 9] {, }]"
}
