# =============================================================================
# macro_place.tcl : shelf placement of RAM macros from the core corner
# =============================================================================

# RAM tiles are packed in rows from the lower left corner of the core, in
# name order so the tiles of one RAM sit side by side. The automatic macro
# placer took longer than a whole small layout on a flat netlist. Every
# macro has its pins on its left edge, so each gets a routing channel there.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 10.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

set x [expr {$core_lx + $channel}]
set y [expr {$core_ly + $halo_y}]
set row_height 0.0
foreach entry [lsort -dictionary -index 0 $macros] {
  lassign $entry name inst
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]

  # next shelf
  if {$x + $width + $halo_x > $core_ux} {
    set x [expr {$core_lx + $channel}]
    set y [expr {$y + $row_height + 2 * $halo_y}]
    set row_height 0.0
  }
  if {$y + $height + $halo_y > $core_uy} {
    error "macro_place.tcl: $name does not fit in the core"
  }

  place_macro -macro_name $name -location [list $x $y] -orientation R0
  set x [expr {$x + $width + $channel}]
  set row_height [expr {max($row_height, $height)}]
}
