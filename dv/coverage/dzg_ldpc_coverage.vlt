// =============================================================================
// dzg_ldpc_coverage.vlt : coverage scope of the LDPC Verilator builds
// =============================================================================

`verilator_config

// Testbenches, checkers and macro models count no coverage
coverage_off -file "*dv/*.sv"
coverage_on -file "*rtl/dzg_*.sv"

// Cover points read single fields of the status, descriptor and edge
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/dzg_ldpc_cover.sv"

// The issue cover points share the file of the top-level ones
lint_off -rule DECLFILENAME -file "*dv/coverage/dzg_ldpc_cover.sv"
