# Synthesis and timing of one build
#
# Run as: gatesyn tools/synth.tcl TOP OUT_DIR SDC "LIBERTY FILES" "LEF FILES" "FILE LISTS"
#   "DONT USE PATTERNS" "KEPT MODULES"
# The standard-cell libraries come first, because the first one sets the units, and the macro
# libraries last. The kept modules are the units, so that netlist names tell the units apart.

lassign $argv top out_dir sdc_file liberty_files lef_files file_lists dont_use kept_modules

file mkdir $out_dir

# Expand a file list into sources, include folders and defines
proc expand_list {list_file sources_var includes_var {defines_var defines}} {
  upvar $sources_var sources
  upvar $includes_var includes
  upvar $defines_var defines
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> folders]} {
      foreach folder [split [string trimright $folders +] +] {
        lappend includes $folder
      }
    } elseif {[regexp {^\+define\+(.*)$} $line -> names]} {
      foreach name [split [string trimright $names +] +] {
        lappend defines $name
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      expand_list $nested sources includes defines
    } else {
      lappend sources $line
    }
  }
}

# Read the libraries
puts "synthesis: reading [llength $liberty_files] libraries"
read_liberty -dont_use $dont_use $liberty_files
read_lef $lef_files

# Name the sources
set sources {}
set includes {}
set defines {}
foreach list_file $file_lists {
  expand_list $list_file sources includes defines
}
puts "synthesis: [llength $sources] sources"
set read_options [list -top $top]
foreach folder [lsort -unique $includes] {
  lappend read_options -include $folder
}
foreach name $defines {
  lappend read_options -define $name
}
read_rtl {*}$read_options $sources

# Keep register polarity, so that register names match the source in reports and proofs
set_design_rules -same_polarity
set_thread_count 2
set_keep_hierarchy $kept_modules

# Build the buffer trees of wide register nets here, so that the path reports see them
set_layout_estimate -figures {pin_trees 4}

# Constrain and build
puts "synthesis: reading constraints $sdc_file"
read_sdc $sdc_file
puts "synthesis: building $top"
synthesize -stages $out_dir/stages

# Write the netlist and its records
write_netlist -flat -paths $out_dir/$top.v
write_register_record -flat $out_dir/registers.tsv
puts "synthesis: netlist written to $out_dir/$top.v"

# Report results
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_wns -as_given > $out_dir/wns.rpt
report_tns -as_given > $out_dir/tns.rpt
report_checks -as_given -path_count 1000000 -format end > $out_dir/endpoints.rpt
report_checks -as_given -path_count 200 -digits 1 > $out_dir/paths.rpt

# Pick the worst endpoint of each unit, by the instance that the name begins with
set channel [open $out_dir/endpoints.rpt r]
array set worst {}
while {[gets $channel line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    continue
  }
  set unit top
  if {[regexp {^(u_[a-z_]+)/} $end -> instance] && $instance ne "u_rst_sync"} {
    set unit $instance
  }
  if {![info exists worst($unit)] || $slack < [lindex $worst($unit) 0]} {
    set worst($unit) [list $slack $start $end]
  }
}
close $channel

# Report the full path of each, and count its cells
set unit_report $out_dir/unit_paths.rpt
set table [open $out_dir/units.tsv w]
puts $table "unit\tstart\tend\tslack_ps\tdepth"
file delete $unit_report
foreach unit [lsort [array names worst]] {
  lassign $worst($unit) slack start end
  if {[string first / $end] >= 0} {
    set end_object [get_pins $end]
  } else {
    set end_object [get_ports $end]
  }
  report_checks -as_given -to $end_object -digits 1 > $out_dir/unit_path.tmp
  set channel [open $out_dir/unit_path.tmp r]
  set text [read $channel]
  close $channel
  set depth [regexp -all -line {^\s+\S+\s+\S+ [v^]\s+\d+\s+\S+\s+\S+\s+\S+/\S+ -> \S+ \(} $text]
  if {[string match */CLK $start] && $depth > 0} {
    incr depth -1
  }
  set report [open $unit_report a]
  puts -nonewline $report $text
  close $report
  puts $table "$unit\t$start\t$end\t[format %.0f $slack]\t$depth"
}
file delete $out_dir/unit_path.tmp
close $table
puts "synthesis: reports written to $out_dir"
