// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// Test backdoor arguments are plain ints sized for any RAM geometry
lint_off -rule UNUSEDSIGNAL -file "*/nwl_ram_*.sv" -match "*function variable*"

// Macro model backdoor arguments share the wrapper's int signature
lint_off -rule UNUSEDSIGNAL -file "*/macro/*.sv" -match "*function variable*"
