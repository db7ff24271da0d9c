// =============================================================================
// verilator.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Shared packages define limits and types that each build uses only in part.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*.sv"
