// =============================================================================
// coverage.vlt : coverage only of the design sources
// =============================================================================
`verilator_config

// Testbenches and the RAM macro models
coverage_off -file "dv/*"
