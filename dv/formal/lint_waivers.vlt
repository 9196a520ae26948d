// =============================================================================
// lint_waivers.vlt : Verilator waivers for the formal harness lint
// =============================================================================
`verilator_config

// Each harness compiles only the package constants of its own block
lint_off -rule UNUSEDPARAM -file "*/nwl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/fv_nwl_pkg.sv"
