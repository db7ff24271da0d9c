# =============================================================================
# elab.tcl : read a build, check for latches, loops and driver faults
# =============================================================================

set build [lindex $argv 0]

yosys read_slang -D SYNTHESIS --top $build -F rtl/$build.f
yosys hierarchy -check -top $build
yosys proc
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys flatten
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
