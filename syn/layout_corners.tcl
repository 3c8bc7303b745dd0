# Per-corner layout figures

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report_file w]

# Timing and power of each corner
foreach corner $::env(CORNERS) {
  puts $channel "corner $corner"
  puts $channel "  clock_period_ps [get_property [lindex [all_clocks] 0] period]"
  puts $channel "  setup_wns_ps [worst_slack -max -corner $corner]"
  puts $channel "  setup_tns_ps [total_negative_slack -max -corner $corner]"
  puts $channel "  hold_wns_ps [worst_slack -min -corner $corner]"
  puts $channel "  hold_tns_ps [total_negative_slack -min -corner $corner]"

  # Take the reset recovery and removal slack
  set reset_pins [all_registers -async_pins]
  set recovery ""
  set removal ""
  if {[llength $reset_pins] > 0} {
    set recovery [lindex [find_timing_paths -to $reset_pins -path_delay max -corner $corner] 0]
    set removal [lindex [find_timing_paths -to $reset_pins -path_delay min -corner $corner] 0]
  }
  if {$recovery ne "" && $removal ne ""} {
    puts $channel "  reset_recovery_ps [expr {[$recovery slack] * 1e12}]"
    puts $channel "  reset_removal_ps [expr {[$removal slack] * 1e12}]"
  }

  # Take the total of the power report
  set power_file $::env(REPORTS_DIR)/6_power_$corner.rpt
  report_power -corner $corner > $power_file
  set power_channel [open $power_file r]
  set power_text [read $power_channel]
  close $power_channel
  if {[regexp -line {^Total\s+\S+\s+\S+\s+\S+\s+(\S+)} $power_text -> total]} {
    puts $channel "  power_w $total"
  }
}

# Sum the cell and macro areas over the core
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
set macro_area 0.0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
    incr macro_count
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $channel "area"
puts $channel "  core_um2 [format %.1f $core_area]"
puts $channel "  cell_um2 [format %.1f $cell_area]"
puts $channel "  macro_um2 [format %.1f $macro_area]"
puts $channel "  macro_count $macro_count"
puts $channel "  utilisation [format %.4f [expr {($cell_area + $macro_area) / $core_area}]]"
close $channel
puts "layout figures written to $report_file"
