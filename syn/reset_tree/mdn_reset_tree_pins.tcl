# Reset tree pin places

# Put the clock and the raw reset at the middle of the bottom edge, and the unit pins at the
# corners and along the edges of a die the size of the whole block, so that the longest branch
# of the tree is at least as long as any branch to a unit pin in the block.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set width [expr {double([$die xMax]) / $dbu}]
set height [expr {double([$die yMax]) / $dbu}]
set edge 1.0
set span 2.0

# Keep one pin to a short stretch of an edge, where pin placement puts it on a track
proc reset_tree_pin {name side position} {
  upvar span span
  set low [expr {$position - $span / 2}]
  set high [expr {$position + $span / 2}]
  set_io_pin_constraint -pin_names [list $name] -region "$side:$low-$high"
}

reset_tree_pin clk_i bottom [expr {$width / 2 - 2.0}]
reset_tree_pin rst_ni bottom [expr {$width / 2 + 2.0}]

set places [list \
  [list left $edge] [list left [expr {$height - $edge}]] \
  [list right $edge] [list right [expr {$height - $edge}]] \
  [list left [expr {$height / 2}]] [list right [expr {$height / 2}]] \
  [list top [expr {$width / 2}]] [list top [expr {$width / 4}]] \
  [list top [expr {3 * $width / 4}]] [list bottom [expr {$width / 4}]] \
  [list bottom [expr {3 * $width / 4}]]]
set index 0
foreach place $places {
  reset_tree_pin "unit_rst_no\[$index\]" [lindex $place 0] [lindex $place 1]
  incr index
}
puts "reset tree: [llength $places] unit pins kept to the edges of a die of $width x $height um"
