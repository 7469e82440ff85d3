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

// The stash aging sweep is not built yet, so the epoch pulses have no
// reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mnd_cfg_if.sv" -match "*'epoch_pulse'*"

// Error handling is not built yet: the victim's error flags, the poison
// answer and the full-line flag of the S4 lookup have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mnd_darray_if.sv" -match "*'victim'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mnd_mshr_if.sv" -match "*'s4_poisoned'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mnd_mshr_if.sv" -match "*'s4_full'*"
