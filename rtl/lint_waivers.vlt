// ============================================================================
// lint_waivers.vlt  Lint waivers, each with its reason
// ============================================================================
// A slang waiver is written as a comment line "// slang: -Wno-NAME  reason".

`verilator_config

// The package holds the whole register map and every width, and each build
// reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mbp_pkg.sv"

// The 2048x39 macro is used 32 bits wide, so its upper seven read bits are left open
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mbp_ram_sp.sv" -match "*wide_rdata*"
