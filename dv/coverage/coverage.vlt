// ============================================================================
// coverage.vlt : coverage counters of the Verilator test builds
// ============================================================================
`verilator_config

// Only the RTL is measured, and testbench counters only slow the runs
coverage_off -file "dv/*"
