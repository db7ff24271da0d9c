# =============================================================================
# elab.tcl : read a build, check for latches, loops and driver faults
# =============================================================================

yosys -import

set build [lindex $argv 0]

read_slang -D SYNTHESIS --top $build -F rtl/$build.f
hierarchy -check -top $build
proc
opt_clean
check -assert -noinit
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
flatten
opt_clean
check -assert -noinit
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
