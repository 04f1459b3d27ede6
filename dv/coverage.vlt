// =============================================================================
// coverage.vlt : coverage instrumentation of the RTL only
// =============================================================================

`verilator_config

// Testbench, model, checkers, unit bench and the Verilator standard package.
// Cover properties and covergroups keep their user points.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
