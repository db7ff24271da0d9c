# =============================================================================
# port_latency.tcl : neighbour clock latency from the built clock tree
# =============================================================================

# Clock pins of every flop and RAM macro on clk_i. The fakeram macros
# have one clock pin (clk) and the fakeregfile macros two (rclk, wclk).
proc inv_clock_sinks {} {
  set sinks [all_registers -clock clk_i -clock_pins]
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] isBlock]} {
      foreach name {clk rclk wclk} {
        foreach pin [get_pins -quiet "[$inst getName]/$name"] {
          if {[lsearch -exact $sinks $pin] < 0} {
            lappend sinks $pin
          }
        }
      }
    }
  }
  return $sinks
}

# Sets the early and late source latency of clk_port to the earliest and
# latest arrival of clk_i at any sink, over every corner, and returns them
# in ps. Only the rising edge is looked at, because every register and macro
# is clocked on it. Nothing changes while clk_i is still ideal.
proc inv_set_port_latency {} {
  if {![get_property [get_clocks clk_i] is_propagated]} {
    return {0 0}
  }
  set early ""
  set late ""
  foreach pin [inv_clock_sinks] {
    set min [get_property $pin arrival_min_rise]
    set max [get_property $pin arrival_max_rise]
    if {$early == "" || $min < $early} {
      set early $min
    }
    if {$late == "" || $max > $late} {
      set late $max
    }
  }
  if {$early == ""} {
    return {0 0}
  }
  set early [expr {floor($early * 10.0) / 10.0}]
  set late  [expr {ceil($late * 10.0) / 10.0}]
  set_clock_latency -source -early $early [get_clocks clk_port]
  set_clock_latency -source -late  $late  [get_clocks clk_port]
  puts [format "port clock latency: early %.1f ps, late %.1f ps" $early $late]
  return [list $early $late]
}
