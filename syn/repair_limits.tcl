# =============================================================================
# repair_limits.tcl : hold buffer room and neighbour latency before repair
# =============================================================================

source [file join [file dirname [info script]] port_reference.tcl]

# Every RAM macro input has a 50 ps hold time, and most are fed from a flop
# through one gate, so each pin needs about 100 ps of delay at the fast
# corner. A unit with hundreds of macro pins needs more hold buffers than
# the resizer's default cap of 20% of its instances, so the cap is raised.
# Each repair after the clock tree first refers the port delays to the
# tree as it stands (constraint.sdc, port budgets), for setup at the slow
# corner and for hold at the fast one, and the hold pass guards setup
# with the maximum delays moved by the clock spread (port_reference.tcl).
rename repair_timing_helper repair_timing_helper_default

proc repair_timing_helper {args} {
  set setup [expr {[lsearch -exact $args -setup] >= 0}]
  set hold [expr {[lsearch -exact $args -hold] >= 0}]
  if {!$setup && !$hold} {
    set setup 1
    set hold 1
  }
  set options [lsearch -all -inline -not -regexp $args {^-(setup|hold)$}]

  if {$setup} {
    inv_refer_port_delays setup WC
    repair_timing_helper_default -max_buffer_percent 60 -setup {*}$options
  }

  # The resizer reads dont_touch on a reference register or macro as a ban
  # on buffering its data pins too, and stops (RSZ-3009) when such a pin is
  # the only failing load of a net. Hold repair only inserts buffers and
  # sizes its own, so the references are released for the hold pass.
  if {$hold} {
    inv_refer_port_delays hold BC 1
    set references {}
    if {[llength $::inv_reference_cells] > 0} {
      set references [get_cells $::inv_reference_cells]
      unset_dont_touch $references
    }
    repair_timing_helper_default -max_buffer_percent 60 -hold {*}$options
    if {[llength $references] > 0} {
      set_dont_touch $references
    }
    inv_restore_port_delays
  }
}
