// ============================================================================
// coverage.vlt : code left out of Verilator's coverage counters
// ============================================================================

`verilator_config

// The testbenches, models and injection taps are not measured, and counters
// in every inlined copy of a test task would only lengthen the build. The
// cover points of tb_cover are user coverage and stay on.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// The checker modules are excluded from the figures, and their counters in
// every bound copy would only lengthen the build.
coverage_off -file "rtl/chk/*"
coverage_off -file "*/rtl/chk/*"
