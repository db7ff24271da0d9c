# =============================================================================
# macro_shelves.tcl : shelf positions of RAM macros in a core
# =============================================================================

# Macros are packed in rows from the lower left corner, in the order given,
# each with a routing channel at its left (pin) edge and the halo above and
# below. Returns {name x y} for every macro, or an error naming the first
# macro that does not fit.
#
# Rows are one channel apart as well. With halos meeting between rows, the
# pin channel between two short macros above a tall one was closed at the
# bottom, and the power grid step could not reach its standard cell rows.
proc macro_shelves {macros lx ly ux uy channel halo_x halo_y} {
  set x [expr {$lx + $channel}]
  set y [expr {$ly + $halo_y}]
  set row_height 0.0
  set placed {}
  foreach entry $macros {
    lassign $entry name width height

    # next shelf
    if {$x + $width + $halo_x > $ux} {
      set x [expr {$lx + $channel}]
      set y [expr {$y + $row_height + 2 * $halo_y + $channel}]
      set row_height 0.0
    }
    if {$y + $height + $halo_y > $uy} {
      error "$name does not fit in the core"
    }

    lappend placed [list $name $x $y]
    set x [expr {$x + $width + $channel}]
    set row_height [expr {max($row_height, $height)}]
  }
  return $placed
}
