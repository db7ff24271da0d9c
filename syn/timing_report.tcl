# =============================================================================
# timing_report.tcl : slack, cell count and failing paths of one run
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] port_reference.tcl]

set stage $::env(REPORT_STAGE)
set reports $::env(REPORTS_DIR)

# -----------------------------------------------------------------------------
# Load
# -----------------------------------------------------------------------------
if {$stage == "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  # Unplaced, so the reset net is unbuffered: time data pins only.
  set ::sta_recovery_removal_checks_enabled 0
  set corners {WC}
  set checks {max}
} elseif {$stage == "grt"} {
  # Globally routed, before detailed routing. The guides cannot be read back
  # for extraction, so wires are estimated from placement.
  load_design 5_1_grt.odb 5_1_grt.sdc
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement
  set corners {WC BC}
  set checks {max min}
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set corners {WC BC}
  set checks {max min}
}

set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set std_cells 0
set hold_buffers 0
set macros 0
set std_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isCore]} {
    set type [$master getType]
    if {$type == "CORE_WELLTAP" || $type == "CORE_SPACER" || [string match "*TAPCELL*" [$master getName]]} {
      continue
    }
    if {[string match "FILLER*" [$master getName]] || [string match "DECAP*" [$master getName]]} {
      continue
    }
    incr std_cells
    if {[regexp {^hold[0-9]+$} [$inst getName]]} {
      incr hold_buffers
    }
    set std_area [expr {$std_area + $area}]
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
set unrouted 0
if {$stage == "final"} {
  foreach net [$block getNets] {
    if {[$net getSigType] != "SIGNAL" && [$net getSigType] != "CLOCK"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] == "NULL"} {
      incr unrouted
    }
  }
}

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
proc logic_levels {path_end} {
  # outputs along the path, less the launching flop's own output
  set levels 0
  set points [get_property $path_end points]
  foreach point $points {
    if {[get_property [get_property $point pin] direction] == "output"} {
      incr levels
    }
  }
  set start [get_property [lindex $points 0] pin]
  if {[llength [get_ports -quiet [get_full_name $start]]] == 0 && $levels > 0} {
    incr levels -1
  }
  return $levels
}

set summary [dict create]
set paths_file [open $reports/${stage}_failing_paths.txt w]
puts $paths_file [format "%-6s %-4s %10s %6s  %s -> %s" corner chk slack_ps levels startpoint endpoint]

# The port references are taken on the wires of this stage, so that
# sign-off never rests on the tree as it stood before routing, and each
# check at each corner gets its own.
set clock_extremes {}
foreach corner $corners {
  foreach check $checks {
    set clock_extremes [inv_refer_port_delays [expr {$check == "max" ? "setup" : "hold"}] $corner]
    set worst [worst_slack -corner $corner -$check]
    set tns [total_negative_slack -corner $corner -$check]
    dict set summary $corner $check [list $worst $tns]

    report_checks -corner $corner -path_delay $check -group_path_count 10 \
      -fields {fanout cap slew} -digits 1 > $reports/${stage}_${corner}_${check}.rpt

    foreach path_end [find_timing_paths -corner $corner -path_delay $check \
                        -group_path_count 200 -endpoint_path_count 1 -slack_max 0] {
      puts $paths_file [format "%-6s %-4s %10.1f %6d  %s -> %s" $corner $check \
        [get_property $path_end slack] [logic_levels $path_end] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}
close $paths_file

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
# The router writes its report even when it is clean, so a missing report
# is a failure and not a zero.
set drc "-"
if {$stage == "final"} {
  set drc missing
  set drc_file $reports/5_route_drc.rpt
  if {[file exists $drc_file]} {
    set drc 0
    set handle [open $drc_file]
    foreach line [split [read $handle] "\n"] {
      if {[string match "violation type:*" [string trim $line]]} {
        incr drc
      }
    }
    close $handle
  }
}

set line [format "%-16s %-8s %-6s cells %7d  std_area_um2 %9.1f  macros %3d  macro_area_um2 %9.1f" \
  $::env(DESIGN_NAME) $::env(FLOW_VARIANT) $stage $std_cells $std_area $macros $macro_area]
foreach corner $corners {
  foreach check $checks {
    lassign [dict get $summary $corner $check] worst tns
    set name [expr {$check == "max" ? "setup" : "hold"}]
    append line [format "  %s_%s_wns_ps %.1f tns_ps %.1f" $corner $name $worst $tns]
  }
}
if {$stage != "synth"} {
  append line [format "  hold_buffers %d" $hold_buffers]
  dict for {corner values} $clock_extremes {
    append line [format "  %s_clock_min_ps %.1f  %s_clock_max_ps %.1f" \
      $corner [lindex $values 0] $corner [lindex $values 2]]
  }
}
if {$stage == "final"} {
  append line [format "  unrouted_nets %d  drc %s" $unrouted $drc]
}

# -----------------------------------------------------------------------------
# Sign-off
# -----------------------------------------------------------------------------
set misses {}
if {$stage == "final"} {
  foreach corner $corners {
    foreach check $checks {
      set worst [lindex [dict get $summary $corner $check] 0]
      if {$worst < 0} {
        lappend misses "${corner}_$check"
      }
    }
  }
  if {$unrouted > 0} {
    lappend misses unrouted
  }
  if {$drc != 0} {
    lappend misses drc
  }
  append line [format "  signoff %s" [expr {[llength $misses] ? "FAIL([join $misses ,])" : "PASS"}]]
}

set handle [open $reports/${stage}_summary.txt w]
puts $handle $line
close $handle
puts $line

if {[llength $misses] > 0} {
  exit 1
}
