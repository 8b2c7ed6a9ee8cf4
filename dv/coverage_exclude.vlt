// ============================================================================
// coverage_exclude.vlt : testbench files left out of line coverage
// ============================================================================
`verilator_config

// Testbenches, checkers and the model. Their user cover points stay in.
coverage_off -file "dv/*"
