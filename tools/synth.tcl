# Full-size synthesis of the LSU

# The macro libraries must come last in lib_files, because the first
# library read sets the time unit.

lassign $argv top file_list sdc_files out_dir threads unit_modules lib_files keep_mode

# Read a simulator-style file list
proc read_file_list {path} {
  set sources {}
  set includes {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.+)$} $word -> folders]} {
        foreach folder [split [string trimright $folders +] +] {
          lappend includes $folder
        }
      } else {
        lappend sources $word
      }
    }
  }
  close $handle
  return [list $sources $includes]
}

# List the modules that the sources instantiate
proc instantiated_modules {sources} {
  set names {}
  foreach source $sources {
    set handle [open $source r]
    set text [read $handle]
    close $handle
    foreach {match name} [regexp -all -inline -line {^\s*(\w+)\s+(?:#\s*\(|\w+\s*\()} $text] {
      lappend names $name
    }
  }
  return $names
}

puts "synth: top $top, file list $file_list, constraints $sdc_files"
file mkdir $out_dir
set_thread_count $threads

# Read the libraries
foreach lib $lib_files {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the sources
lassign [read_file_list $file_list] sources includes
set include_options {}
foreach folder $includes {
  lappend include_options -include $folder
}
read_rtl -top $top {*}$include_options {*}$sources

# Keep each unit as its own module
set present [instantiated_modules $sources]
set kept {}
foreach unit $unit_modules {
  if {[lsearch -exact $present $unit] >= 0} {
    lappend kept $unit
  } else {
    puts "synth: unit module $unit is not instantiated"
  }
}
# Under ports each unit is built as written, so flops that only feed unread
# outputs stay. Under used they go, as in the assembled layout.
if {[llength $kept] > 0} {
  if {$keep_mode eq "ports"} {
    set_keep_hierarchy -ports {*}$kept
  } elseif {$keep_mode eq "used"} {
    set_keep_hierarchy {*}$kept
  } else {
    error "synth: keep mode must be ports or used, not '$keep_mode'"
  }
}
puts "synth: kept modules ($keep_mode): $kept"

# Registers store the value of the source, for equivalence checks
set_design_rules -same_polarity
set_reset_inputs rst_ni

# Constraints and build
foreach sdc_file $sdc_files {
  read_sdc $sdc_file
}
synthesize -effort medium -stages $out_dir/stages

# Write the reports
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 500 -format end > $out_dir/paths_end.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_estimate > $out_dir/estimate.txt

# List every register and macro by full instance name
set handle [open $out_dir/registers.tsv w]
puts $handle "kind\tinstance\tcell"
foreach cell [all_registers -cells -edge_triggered] {
  if {![get_property $cell is_macro]} {
    puts $handle "flop\t[get_full_name $cell]\t[get_property $cell ref_name]"
  }
}
foreach cell [all_registers -cells -level_sensitive] {
  puts $handle "latch\t[get_full_name $cell]\t[get_property $cell ref_name]"
}
foreach cell [get_cells -hierarchical -filter "is_macro==1"] {
  puts $handle "macro\t[get_full_name $cell]\t[get_property $cell ref_name]"
}
close $handle

write_netlist $out_dir/rdl_top.v
puts "synth: reports written to $out_dir"
