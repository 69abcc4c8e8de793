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

// The build without the front end leaves the antenna inputs open
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mbp_top.sv" -match "*s_axis_ant*"

// The controller paces its pushes by full alone, so started is read only by
// the bound monitors
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mbp_vq_if.sv" -match "*'started'*"

// Job entries are word addresses, so entry bits 1:0 are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mbp_job_if.sv" -match "*'entry'*"

// Only the front end reads the change in flight, so the build without it
// leaves pending and pending_owner open
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mbp_own_if.sv" -match "*'pending'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mbp_own_if.sv" -match "*'pending_owner'*"

// The per-owner refusal pulses are read only by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mbp_own_if.sv" -match "*'refused'*"

// The code generator, which consumes advance and count, is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mbp_code_if.sv" -match "*'advance'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mbp_code_if.sv" -match "*'count'*"
