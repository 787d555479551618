// =============================================================================
// coverage.vlt : coverage scope of the Verilator builds
// =============================================================================
`verilator_config

// testbench sources
coverage_off -file "*dv/*"
