# =============================================================================
# gate_sim.tcl : synthesized netlist flattened to cell functions for Verilator
# =============================================================================

# usage: yosys -c gate_sim.tcl -- netlist top out
lassign $argv netlist top out

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# standard cells, their Liberty functions become logic
foreach group {AO INVBUF OA SIMPLE SEQ} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*] {
    yosys read_liberty -overwrite -ignore_miss_func $lib
  }
}

# macros stay black boxes, the macro models take their place
foreach lib [glob $lib_dir/fake*.lib] {
  yosys read_liberty -lib $lib
}

yosys read_verilog $netlist
yosys hierarchy -check -top $top
yosys flatten
yosys opt_clean -purge
yosys rename $top ${top}_gate
yosys write_verilog -noattr $out
