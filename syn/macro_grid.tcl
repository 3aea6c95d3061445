# Register-file macro pins on the routing grid
#
# The register files have their pins on M4 at a 0.144 um pitch along one edge. Placed on the
# row grid, the pins fall between M4 tracks, and the router leaves spacing and short faults at
# every pin column. We move each macro by less than one track so that its pins sit on M4 and
# M5 tracks, and fix it there.
set block [ord::get_db_block]
set tech [ord::get_db_tech]

proc track_offset {block tech layer_name axis} {
  set grid [$block findTrackGrid [$tech findLayer $layer_name]]
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  set origin [lindex $lines 0]
  set step [expr {[lindex $lines 1] - $origin}]
  return [list $origin $step]
}

# move that puts a coordinate on the nearest track
proc snap_move {coordinate origin step} {
  set delta [expr {($coordinate - $origin) % $step}]
  if {$delta > $step / 2} {
    return [expr {$step - $delta}]
  }
  return [expr {-$delta}]
}

lassign [track_offset $block $tech M4 y] m4_origin m4_step
lassign [track_offset $block $tech M5 x] m5_origin m5_step

set moved 0
foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }
  set center_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set center_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  set move_x [snap_move $center_x $m5_origin $m5_step]
  set move_y [snap_move $center_y $m4_origin $m4_step]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $move_x}] [expr {$y + $move_y}]
  $inst setPlacementStatus FIRM
  incr moved
}
puts "macro_grid: $moved macros put on the M4 and M5 tracks"
