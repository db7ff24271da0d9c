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
# Refers every port delay on clk_i to the earliest and latest clock pins of
# each corner. An input launches from the latest
# pin in a setup check and from the earliest in a hold check, and an output
# is captured at the earliest pin in a setup check and at the latest in a
# hold check. The timer takes the worst of the references in each check,
# so every check is at least as hard as with the neighbour's flop on any of
# the unit's own clock pins. The delay values are read back from the
# constraints in force, so constraint.sdc stays their only source. Nothing
# changes while clk_i is ideal.
proc inv_refer_port_delays {} {
  set ::inv_reference_cells {}
  if {![get_property [get_clocks clk_i] is_propagated]} {
    return {}
  }
  set extremes [inv_clock_extremes]
  set early_pins {}
  set late_pins {}
  dict for {corner values} $extremes {
    lassign $values early early_pin late late_pin
    if {[lsearch -exact $early_pins $early_pin] < 0} {
      lappend early_pins $early_pin
    }
    if {[lsearch -exact $late_pins $late_pin] < 0} {
      lappend late_pins $late_pin
    }
  }

  # The timer holds a reference pin as an object, so the few reference
  # registers and macros keep their masters to avoid a reference left on a
  # pin that the resizer has replaced.
  foreach ref [concat $early_pins $late_pins] {
    set_dont_touch [get_cells -of_objects [get_pins $ref]]
  }

  set sdc [file join $::env(OBJECTS_DIR) port_reference.sdc]
  write_sdc -no_timestamp $sdc
  set handle [open $sdc]
  set text [read $handle]
  close $handle

  # one group of ports for each kind, check and value, with its references
  set groups [dict create]
  set references [dict create]
  set unreferenced 0
  set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk_i\}\] -(min|max) -add_delay (?:-reference_pin \[get_pins \{([^\}]+)\}\] )?\[get_ports \{([^\}]+)\}\]$}
  foreach line [split $text "\n"] {
    if {[regexp $pattern $line -> kind value check ref port]} {
      set key [list $kind $check $value]
      if {![dict exists $groups $key] || [lsearch -exact [dict get $groups $key] $port] < 0} {
        dict lappend groups $key $port
      }
      if {$ref == ""} {
        set unreferenced 1
      } else {
        set name [get_full_name [get_pins $ref]]
        if {![dict exists $references $key] || [lsearch -exact [dict get $references $key] $name] < 0} {
          dict lappend references $key $name
        }
      }
    } elseif {[string match "set_*put_delay*" $line]} {
      error "port_reference: cannot read back the port delay: $line"
    }
  }

  # The delays from the ideal edge are replaced once. Later calls only add
  # the new extreme pins, because the timer cannot unset a delay with a
  # reference pin safely, and an added reference of the same clock tree
  # never makes a check easier.
  if {$unreferenced} {
    if {[dict size $references] > 0} {
      error "port_reference: port delays with and without reference pins"
    }
    unset_input_delay -clock clk_i [all_inputs -no_clocks]
    unset_output_delay -clock clk_i [all_outputs]
  }
  dict for {key ports} $groups {
    lassign $key kind check value
    if {($kind == "input") == ($check == "max")} {
      set refs $late_pins
    } else {
      set refs $early_pins
    }
    set present {}
    if {[dict exists $references $key]} {
      set present [dict get $references $key]
    }
    foreach ref $refs {
      if {[llength [get_pins -quiet $ref]] != 1} {
        error "port_reference: no single pin $ref"
      }
      if {[lsearch -exact $present [get_full_name [get_pins $ref]]] >= 0} {
        continue
      }
      set_${kind}_delay -clock clk_i -$check -add_delay -reference_pin [get_pins $ref] \
        $value [get_ports $ports]
    }
  }

  # every register and macro that a port delay now refers to
  set cells {}
  foreach ref [concat {*}[dict values $references] $early_pins $late_pins] {
    lappend cells [get_full_name [get_cells -of_objects [get_pins $ref]]]
  }
  set ::inv_reference_cells [lsort -unique $cells]

  dict for {corner values} $extremes {
    puts [format "port reference %s: earliest %.1f ps at %s, latest %.1f ps at %s" \
      $corner {*}$values]
  }
  return $extremes
}
