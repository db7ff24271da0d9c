# =============================================================================
# repair_limits.tcl : hold buffer room and neighbour latency before repair
# =============================================================================

source [file join [file dirname [info script]] port_reference.tcl]

# Every RAM macro input has a 50 ps hold time, and most are fed from a flop
# through one gate, so each pin needs about 100 ps of delay at the fast
# corner. A unit with hundreds of macro pins needs more hold buffers than
# the resizer's default cap of 20% of its instances, so the cap is raised.
# Each repair after the clock tree first refers the port delays to the
# tree as it stands (constraint.sdc, port budgets).
rename repair_timing_helper repair_timing_helper_default

proc repair_timing_helper {args} {
  inv_refer_port_delays
  repair_timing_helper_default -max_buffer_percent 60 {*}$args
}
