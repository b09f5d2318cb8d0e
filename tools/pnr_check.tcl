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

# Take the worst recovery and removal slack of each corner
# The timer keeps these checks in the asynchronous path group. A corner
# where it finds none fails, because the release of rst_ni is then untimed.
puts "pnr: recovery and removal checks enabled: $::sta_recovery_removal_checks_enabled"
set faults {}
foreach corner $::env(CORNERS) {
  foreach {delay check} {max recovery min removal} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -path_group asynchronous \
                -group_path_count 1000000 -endpoint_path_count 1]
    set count 0
    set worst {}
    set worst_pin {}
    foreach end $ends {
      if {[$end check_role] ne $check} {
        continue
      }
      incr count
      set slack [sta::time_sta_ui [$end slack]]
      if {$worst eq {} || $slack < $worst} {
        set worst $slack
        set worst_pin [get_full_name [[$end path] pin]]
      }
    }
    if {$count == 0} {
      puts "pnr: corner $corner, no $check check found"
      lappend faults "$corner $check not checked"
      continue
    }
    puts [format "pnr: corner %s, worst %s slack %.1f ps at %s, %d pins checked" \
            $corner $check $worst $worst_pin $count]
    if {$worst < 0} {
      lappend faults [format "%s %s %.1f ps" $corner $check $worst]
    }
  }
}
if {[llength $faults] == 0} {
  puts "TEST pnr.reset_release PASS"
} else {
  puts "TEST pnr.reset_release FAIL [join $faults {, }]"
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
