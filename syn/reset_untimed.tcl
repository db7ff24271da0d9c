# =============================================================================
# reset_untimed.tcl : no recovery or removal checks before placement
# =============================================================================

# The synchronized reset is one unbuffered net until the resizer builds its
# tree after global placement, so its recovery arcs would only show the
# unbuffered fanout. Data pins are timed as usual.
set ::sta_recovery_removal_checks_enabled 0
