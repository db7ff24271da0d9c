# =============================================================================
# pin_tracks.tcl : pins on every track for a pin-bound core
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
