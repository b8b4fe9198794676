// ============================================================================
// coverage.vlt : coverage scope of the top-level testbench build
// ============================================================================
`verilator_config

// Testbench, checkers and macro models
coverage_off -file "dv/*"
coverage_off -file "syn/*"
