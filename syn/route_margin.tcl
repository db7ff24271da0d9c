# =============================================================================
# route_margin.tcl : hold margin of the repair on global routes
# =============================================================================

source [file join [file dirname [info script]] repair_limits.tcl]

set ::env(HOLD_SLACK_MARGIN) $::env(INV_ROUTE_HOLD_MARGIN)
