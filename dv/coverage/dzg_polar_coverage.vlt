// =============================================================================
// dzg_polar_coverage.vlt : coverage scope of the polar Verilator builds
// =============================================================================

`verilator_config

// Testbenches, checkers and macro models count no coverage
coverage_off -file "*dv/*.sv"
coverage_on -file "*rtl/dzg_*.sv"

// Cover points read single fields of the descriptor, status and operation
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/dzg_polar_cover.sv"

// The list cover points share the file of the top-level ones
lint_off -rule DECLFILENAME -file "*dv/coverage/dzg_polar_cover.sv"
