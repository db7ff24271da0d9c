# =============================================================================
# pin_tracks.tcl : pin tracks and pin-free edges for the pin placer
# =============================================================================

source [file join [file dirname [info script]] reset_untimed.tcl]

# A core marked by floorplan_size.tcl is too small for the default pitch of
# two tracks on M4 and M5, so its pins take the closest tracks of each pin
# layer that are INV_PIN_MIN_DISTANCE apart. At 64 nm that is every track
# of M6 and M7 and every other track of M4 and M5: with pins on every 48 nm
# track, detailed routing could not reach neighbouring pins on M4 and M5
# without shorts and spacing violations at the die edge.
set block [ord::get_db_block]
if {[odb::dbIntProperty_find $block inv_pin_tracks] != "NULL"} {
  set tech [[ord::get_db] getTech]
  set horizontal {}
  set vertical {}
  foreach layer $::env(INV_PIN_TRACK_LAYERS) {
    if {[[$tech findLayer $layer] getDirection] == "HORIZONTAL"} {
      lappend horizontal $layer
    } else {
      lappend vertical $layer
    }
  }
  set ::env(IO_PLACER_H) $horizontal
  set ::env(IO_PLACER_V) $vertical
  set ::env(PLACE_PINS_ARGS) "-min_distance $::env(INV_PIN_MIN_DISTANCE)"
}

# A unit whose macro rows reach the die edge can keep its pins off the
# stretches of edge that face a macro closer than INV_PINS_CLEAR_OF_MACROS
# (um). Pins placed there share the narrow strip between the macro and the
# edge with the wires of every neighbouring pin, and the flops beside them
# pull the clock tree into that strip as well. Unset or 0 keeps the default.
if {[info exists ::env(INV_PINS_CLEAR_OF_MACROS)] && $::env(INV_PINS_CLEAR_OF_MACROS) > 0} {
  set dbu [$block getDbUnitsPerMicron]
  set die [$block getDieArea]
  set die_x0 [expr {double([$die xMin]) / $dbu}]
  set die_y0 [expr {double([$die yMin]) / $dbu}]
  set die_x1 [expr {double([$die xMax]) / $dbu}]
  set die_y1 [expr {double([$die yMax]) / $dbu}]
  set reach $::env(INV_PINS_CLEAR_OF_MACROS)
  set excluded {}
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    set box [$inst getBBox]
    set x0 [expr {double([$box xMin]) / $dbu}]
    set y0 [expr {double([$box yMin]) / $dbu}]
    set x1 [expr {double([$box xMax]) / $dbu}]
    set y1 [expr {double([$box yMax]) / $dbu}]
    # edge, distance from it, and the stretch it faces
    foreach {edge distance from to} [list \
        left   [expr {$x0 - $die_x0}] $y0 $y1 \
        right  [expr {$die_x1 - $x1}] $y0 $y1 \
        bottom [expr {$y0 - $die_y0}] $x0 $x1 \
        top    [expr {$die_y1 - $y1}] $x0 $x1] {
      if {$distance < $reach} {
        set region [format "%s:%.3f-%.3f" $edge $from $to]
        lappend excluded -exclude $region
      }
    }
  }
  if {[llength $excluded] > 0} {
    set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excluded]
    puts "pin_tracks.tcl: [expr {[llength $excluded] / 2}] stretches of die edge\
      within $reach um of a macro take no pins"
  }
}
