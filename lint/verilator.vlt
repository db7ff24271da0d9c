// =============================================================================
// lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Shared packages define limits and types that each build uses only in part.
lint_off -rule UNUSEDPARAM -file "*/inv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/inv_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/inv_parse_pkg.sv"

// The action's queue field is the customary name; the C++ clash is harmless
// because Verilator renames it in the generated model.
lint_off -rule SYMRSVDWORD -file "*/inv_pkg.sv" -match "*queue*"

// bucket_a and bucket_b take the whole hash and use the bits a size needs.
lint_off -rule UNUSEDSIGNAL -file "*/inv_pkg.sv" -match "*hash*"

// Assertions disable on the asynchronous reset; that use is not logic.
lint_off -rule SYNCASYNCNET

// profile_mask reads every profile field but the seed, which only hashes.
lint_off -rule UNUSEDSIGNAL -file "*/inv_pkg.sv" -match "*'profile'*"


// The lookup variant has one counter block; the inputs of the second are
// ignored, as the specification's register map states.
lint_off -rule UNUSEDSIGNAL -file "*/inv_ctrl_counters.sv" -match "*cnt_i*"
