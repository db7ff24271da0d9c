# =============================================================================
# constraint.sdc : clock and port timing, ASAP7 at 450 MHz
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 2222

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every port meets a flop of a neighbour block on the same chip clock tree,
# which balances the neighbour's flops with ours. The delays below therefore
# count from the neighbour's clock arrival and not from the ideal edge.
# While clk_i is ideal the two are the same. After clock tree synthesis the
# flow refers each delay to the earliest or latest clock pin of the unit,
# whichever makes the check at hand harder at its corner
# (syn/port_reference.tcl), so that setup and hold at every port stay at
# least as hard as on the chip.
#
# The neighbour's clock-to-output and the wiring between blocks take 30% of
# the period on the way in, and its input logic and setup take 30% on the
# way out. The earliest input change is the neighbour's fast-corner
# clock-to-output, and the earliest safe output change covers the
# neighbour's hold time.
set input_max  [expr {0.30 * $clk_period}]
set input_min  [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min 20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -max $input_max  $data_inputs
set_input_delay  -clock clk_i -min $input_min  $data_inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# At a top, rst_ni only clears the two synchronizer flops, asynchronously,
# and its release is resampled there, so that arc has no timing relation to
# the clock. The synchronized reset behind them is timed in full after
# placement. A unit laid out alone takes an already synchronized rst_ni,
# which stays timed like any other input.
set reset_sync [get_cells -quiet {u_rst_sync.*}]
if {[llength $reset_sync] > 0} {
  set_false_path -from [get_ports rst_ni] -to $reset_sync
}
