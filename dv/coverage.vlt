// =============================================================================
// coverage.vlt : line coverage of the RTL only
// =============================================================================
`verilator_config

// Benches, models and checkers keep their cover properties but no line points
coverage_off -file "dv/*"
