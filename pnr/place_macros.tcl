# ============================================================================
# place_macros.tcl  Register file macros in rows with pin channels
# ============================================================================

# The macro placer left some macros 0.5 um to 1.5 um apart, whatever the
# halo, and the router then left hundreds of spacing violations where over
# 200 pins on one macro edge faced a narrow gap. Every macro is put in R0,
# with its pins on its left edge, in rows from the bottom of the core, and
# each pin edge faces a channel of pin_channel um. The macros are placed so
# that their pin centres lie on M4 tracks, an M3 track runs 7 nm and an M5
# track 16 nm left of their pin edge. Where an M5 track crossed the 24 nm
# pins, the router left spacing faults at most of the pins, and where an M3
# track did, at a few. The placer locks the macros, so each is unlocked
# before it moves and fixed after.
set pin_channel 16.0
set row_gap     4.0
set m3_offset   0.007
set m5_offset   0.016

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set core [$block getCoreArea]
set channel [expr {round($pin_channel * $dbu)}]
set gap [expr {round($row_gap * $dbu)}]

# Macros in name order
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}

if {[llength $names] > 0} {
  # M4 track grid
  set tracks [[$block findTrackGrid [$tech findLayer M4]] getGridY]
  set track_start [lindex $tracks 0]
  set track_pitch [expr {[lindex $tracks 1] - $track_start}]
  # Vertical tracks, as start, pitch and distance left of the pin edge
  set columns {}
  foreach {layer distance} [list M3 $m3_offset M5 $m5_offset] {
    set xs [[$block findTrackGrid [$tech findLayer $layer]] getGridX]
    lappend columns [list [lindex $xs 0] [expr {[lindex $xs 1] - [lindex $xs 0]}] \
      [expr {round($distance * $dbu)}]]
  }

  set x [expr {[$core xMin] + $channel}]
  set y [$core yMin]
  foreach name [lsort $names] {
    set inst [$block findInst $name]
    set master [$inst getMaster]
    set width [$master getWidth]
    set height [$master getHeight]

    # Centre of the first signal pin above the macro origin
    set pin_centre ""
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] eq "SIGNAL"} {
        set shape [lindex [[lindex [$mterm getMPins] 0] getGeometry] 0]
        set pin_centre [expr {([$shape yMin] + [$shape yMax]) / 2}]
        break
      }
    }

    if {$x + $width + $channel > [$core xMax]} {
      set x [expr {[$core xMin] + $channel}]
      set y [expr {$y + $height + $gap}]
    }
    set offset [expr {($y + $pin_centre - $track_start) % $track_pitch}]
    set place_y [expr {$offset == 0 ? $y : $y + $track_pitch - $offset}]
    set place_x $x
    while {1} {
      set aligned 1
      foreach column $columns {
        lassign $column start pitch distance
        if {($place_x - $start - $distance) % $pitch != 0} {
          set aligned 0
        }
      }
      if {$aligned} {
        break
      }
      incr place_x
    }
    if {$place_y + $height > [$core yMax]} {
      error "place_macros: $name does not fit in the core"
    }

    $inst setPlacementStatus PLACED
    $inst setOrient R0
    $inst setLocation $place_x $place_y
    $inst setPlacementStatus FIRM
    puts [format "place_macros: %s at %.3f %.3f" $name \
      [expr {double($place_x) / $dbu}] [expr {double($place_y) / $dbu}]]
    set x [expr {$place_x + $width + $channel}]
  }
}
