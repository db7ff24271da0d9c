# =============================================================================
# floorplan_size.tcl : core large enough for its macros and pins
# =============================================================================

source [file join [file dirname [info script]] reset_untimed.tcl]
source [file join [file dirname [info script]] macro_shelves.tcl]

# The shelves of macro_place.tcl leave a pin channel beside every macro, so
# a unit that is mostly RAM does not fit a core sized for 40% utilization,
# and a unit with wide ports may not fit its pins on the die edge. The
# utilization is set here to the smallest square core that holds both, with
# two microns spare for the snapping of the core to the placement grid.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 10.0
set spare 2.0

# Dead logic goes first, as the floorplan would size the core without it.
eliminate_dead_logic

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Design area and macros
# -----------------------------------------------------------------------------
set design_area 0.0
set macro_area 0.0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set design_area [expr {$design_area + $width * $height}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $width * $height}]
    lappend macros [list [$inst getName] $width $height]
  }
}
set cell_area [expr {$design_area - $macro_area}]
set macros [lsort -dictionary -index 0 $macros]

# -----------------------------------------------------------------------------
# Core side
# -----------------------------------------------------------------------------
# A pin takes two 48 nm tracks on the die edge and the corners take none, so
# about one pin fits in every 0.1 um of perimeter. A unit with wide ports
# gets a die with 10% more edge than its pins need.
set pins [llength [$block getBTerms]]
set pin_side [expr {1.1 * $pins * 0.1 / 4.0 - 2.0 * $::env(CORE_MARGIN)}]

# The power grid has one strap pair on M5 and M6 every 5.4 um, and a core
# narrower than two pitches cannot hold them, which stops a unit of a few
# cells in the grid step.
set grid_side [expr {2 * 5.4}]

# The utilization target applies to the standard cells, and a macro counts
# with its outline only. The shelves below then add the room around the
# macros. A core sized for 40% of the macro area as well was mostly empty,
# which stretched the nets, and detailed routing time and memory grow with
# the routed wire rather than with the number of cells.
set utilization $::env(CORE_UTILIZATION)
set area_side [expr {sqrt($macro_area + $cell_area * 100.0 / $utilization)}]

# A unit whose macro rows would fill that core spreads its registers over
# the pin channels, and its clock tree skew can exceed what hold repair on
# the input ports can meet. Such a unit counts its macros at the target
# too, which leaves its logic one open area beside the rows.
if {[info exists ::env(INV_MACROS_AT_TARGET)] && $::env(INV_MACROS_AT_TARGET)} {
  set area_side [expr {sqrt($design_area * 100.0 / $utilization)}]
}

# Pins that would leave the cells at less than a quarter of the target go on
# the tracks of INV_PIN_TRACK_LAYERS instead, each pin on the first track at
# least INV_PIN_MIN_DISTANCE from the last, and the core is sized for that
# pitch. Each layer serves the two edges across its direction. The mark on
# the block tells pin_tracks.tcl to place them so.
if {$pin_side > 2.0 * $area_side} {
  set tech [[ord::get_db] getTech]
  set pins_per_micron 0.0
  foreach layer $::env(INV_PIN_TRACK_LAYERS) {
    set pitch [expr {double([[$tech findLayer $layer] getPitch]) / $dbu}]
    set tracks [expr {ceil($::env(INV_PIN_MIN_DISTANCE) / $pitch - 1e-6)}]
    set pins_per_micron [expr {$pins_per_micron + 0.5 / ($pitch * $tracks)}]
  }
  set pin_side [expr {1.1 * $pins / $pins_per_micron / 4.0 - 2.0 * $::env(CORE_MARGIN)}]
  odb::dbIntProperty_create $block inv_pin_tracks 1
  puts "floorplan_size.tcl: $pins pins on the tracks of $::env(INV_PIN_TRACK_LAYERS),\
    $::env(INV_PIN_MIN_DISTANCE) um apart at least"
}

set side [expr {max($area_side, $pin_side, $grid_side)}]
set base_side $side

# same shelves as macro_place.tcl
while {[catch {macro_shelves $macros 0.0 0.0 [expr {$side - $spare}] [expr {$side - $spare}] \
                 $channel $halo_x $halo_y}]} {
  set side [expr {$side + 1.0}]
}

# A core that its shelves stretch past 250 um is mostly pin channel, and
# detailed routing memory grows with the die. Its macros go into mirrored
# pairs that share one channel, and the core is sized for those instead.
if {$side > 250.0 && $side > $base_side} {
  set side $base_side
  while {[catch {macro_columns $macros 0.0 0.0 [expr {$side - $spare}] [expr {$side - $spare}] \
                   $channel $halo_x $halo_y}]} {
    set side [expr {$side + 1.0}]
  }
}

set fitted [expr {floor(1000.0 * $design_area / ($side * $side)) / 10.0}]
if {$fitted != $utilization} {
  puts "floorplan_size.tcl: $pins pins, [llength $macros] macros, utilization set from $utilization% to $fitted%"
  set ::env(CORE_UTILIZATION) $fitted
}
