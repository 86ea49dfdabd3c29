// =============================================================================
// dzg_coverage.vlt : coverage scope of the Verilator builds
// =============================================================================

`verilator_config

// Testbenches, checkers and macro models count no coverage
coverage_off -file "*dv/*.sv"
coverage_on -file "*rtl/dzg_*.sv"
