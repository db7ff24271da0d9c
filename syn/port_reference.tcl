# =============================================================================
# port_reference.tcl : port delays referred to the unit's clock arrivals
# =============================================================================

# -----------------------------------------------------------------------------
# Clock arrivals per corner
# -----------------------------------------------------------------------------
# Returns a dict of corner -> {earliest_ps earliest_pin latest_ps latest_pin}
# over the clock pins of every flop and RAM macro, from the rising edge,
# which clocks every register of the design.
proc inv_clock_extremes {} {
  set extremes [dict create]
  foreach corner {WC BC} {
    sta::redirect_string_begin
    report_clock_latency -clocks clk_i -scenes $corner -digits 4
    set text [sta::redirect_string_end]
    set block [lindex [regexp -inline {rise -> rise\n(.*?)\n-+} $text] 1]
    set early [regexp -inline -line {^ *(-?[0-9.]+) +network latency (\S+)$} $block]
    set late [regexp -inline -line {^ {8,}(-?[0-9.]+) network latency (\S+)$} $block]
    if {[llength $early] != 3 || [llength $late] != 3} {
      error "port_reference: no clock latency of clk_i at $corner:\n$text"
    }
    dict set extremes $corner [list [lindex $early 1] [lindex $early 2] \
                                    [lindex $late 1] [lindex $late 2]]
  }
  return $extremes
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Refers every port delay on clk_i to the clock pin that makes one kind of
# check at one corner hardest. A setup check launches an input from the
# latest pin and captures an output at the earliest, and a hold check does
# the reverse. The timer keeps one reference pin per port and clock edge,
# for its minimum and maximum delay alike, so one set of references cannot
# serve both checks. The report therefore times each check at each corner
# under its own references, and repair takes those of the check it makes.
# The delay values are read back from the constraints in force, so
# constraint.sdc stays their only source. Nothing changes while clk_i is
# ideal.
#
# Hold repair guards setup as it inserts buffers, but under the hold
# references it would see the setup check of a port from the wrong clock
# pin: an input launched from the earliest pin and an output captured at
# the latest, which makes a port path look up to the clock spread longer
# in setup slack than it is. With setup_guard set, a hold reference keeps
# its minimum delays and adds the spread between the latest and earliest
# clock pins at WC to every maximum delay, so the guard sees no more setup
# slack than the setup check has. inv_restore_port_delays puts the values
# of the constraints back afterwards.
proc inv_refer_port_delays {check corner {setup_guard 0}} {
  set ::inv_reference_cells {}
  if {![get_property [get_clocks clk_i] is_propagated]} {
    return {}
  }
  set extremes [inv_clock_extremes]
  lassign [dict get $extremes $corner] early early_pin late late_pin
  if {$check == "setup"} {
    set input_pin $late_pin
    set output_pin $early_pin
  } elseif {$check == "hold"} {
    set input_pin $early_pin
    set output_pin $late_pin
  } else {
    error "port_reference: unknown check $check"
  }

  # The timer holds a reference pin as an object, so the reference
  # registers and macros keep their masters to avoid a reference left on a
  # pin that the resizer has replaced.
  set cells {}
  dict for {name values} $extremes {
    foreach pin [list [lindex $values 1] [lindex $values 3]] {
      lappend cells [get_full_name [get_cells -of_objects [get_pins $pin]]]
    }
  }
  set ::inv_reference_cells [lsort -unique $cells]
  inv_release_references
  set_dont_touch [get_cells $::inv_reference_cells]
  odb::dbStringProperty_create [ord::get_db_block] inv_reference_cells $::inv_reference_cells

  set sdc [file join $::env(OBJECTS_DIR) port_reference.sdc]
  write_sdc -no_timestamp $sdc
  set handle [open $sdc]
  set text [read $handle]
  close $handle

  # one group of ports for each kind, check and value
  set groups [dict create]
  set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk_i\}\] -(min|max) -add_delay (?:-reference_pin \[get_pins \{[^\}]+\}\] )?\[get_ports \{([^\}]+)\}\]$}
  foreach line [split $text "\n"] {
    if {[regexp $pattern $line -> kind value bound port]} {
      set key [list $kind $bound $value]
      if {![dict exists $groups $key] || [lsearch -exact [dict get $groups $key] $port] < 0} {
        dict lappend groups $key $port
      }
    } elseif {[string match "set_*put_delay*" $line]} {
      error "port_reference: cannot read back the port delay: $line"
    }
  }

  # A delay of the same port and clock edge is replaced in place, reference
  # pin included, so nothing is unset.
  foreach pin [list $input_pin $output_pin] {
    if {[llength [get_pins -quiet $pin]] != 1} {
      error "port_reference: no single pin $pin"
    }
  }
  set shift 0.0
  if {$check == "hold" && $setup_guard} {
    lassign [dict get $extremes WC] wc_early - wc_late -
    set shift [expr {$wc_late - $wc_early}]
  }
  set ::inv_port_delays {}
  dict for {key ports} $groups {
    lassign $key kind bound value
    set pin [expr {$kind == "input" ? $input_pin : $output_pin}]
    lappend ::inv_port_delays [list $kind $bound $value $pin $ports]
    if {$bound == "max"} {
      set value [expr {$value + $shift}]
    }
    set_${kind}_delay -clock clk_i -$bound -add_delay -reference_pin [get_pins $pin] \
      $value [get_ports $ports]
  }
  puts [format "port reference %s %s: inputs from %s, outputs at %s%s" \
    $check $corner $input_pin $output_pin \
    [expr {$shift > 0.0 ? [format ", maximum delays %.1f ps later for the setup guard" $shift] : ""}]]
  return $extremes
}

# The mark stays in the database from one step to the next, and a cell that
# is no longer a reference would keep it and stop the hold repair of a
# later step on its output (RSZ-3009). The block keeps the names of the
# last references, so every call first releases those.
proc inv_release_references {} {
  set block [ord::get_db_block]
  set property [odb::dbStringProperty_find $block inv_reference_cells]
  if {$property == "NULL"} {
    return
  }
  set names [$property getValue]
  odb::dbProperty_destroy $property
  set cells [get_cells -quiet $names]
  if {[llength $cells] > 0} {
    unset_dont_touch $cells
  }
}

# Puts back the delay values of the constraints on the references of the
# last inv_refer_port_delays, after a repair under the setup guard.
proc inv_restore_port_delays {} {
  if {![info exists ::inv_port_delays]} {
    return
  }
  foreach entry $::inv_port_delays {
    lassign $entry kind bound value pin ports
    set_${kind}_delay -clock clk_i -$bound -add_delay -reference_pin [get_pins $pin] \
      $value [get_ports $ports]
  }
}
