// ============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package holds the constants of every build and unit, and no single
// build reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mnd_pkg.sv"

// The line address helpers take a whole line address and read only the
// field that each returns.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/mnd_pkg.sv" -match "*'line'*"

// The serialization record feeds the testbench's reference model only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mnd_ser_if.sv"

// The checker reset window's seen flags start at zero by their declarations,
// because a random start state gives no register that tells whether a reset
// has arrived. They are simulation checker state, never synthesized.
lint_off -rule PROCASSINIT -file "*rtl/chk/mnd_chk_reset_window.sv"
