# =============================================================================
# pnr_timing.tcl : laypnr timing of the routed NW = 8 layout
# =============================================================================

# Usage: laypnr -exit tools/pnr_timing.tcl, with RESULTS_DIR, PLATFORM_DIR,
# WC_LIB_FILES and BC_LIB_FILES in the environment as the flow sets them

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(RESULTS_DIR)/5_route.odb
read_sdc $::env(RESULTS_DIR)/5_route.sdc
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
extract_parasitics -for_timing -ext_model_file $::env(PLATFORM_DIR)/rcx_patterns.rules

puts "=== setup ==="
report_worst_slack -max
report_tns -max
puts "=== hold ==="
report_worst_slack -min
report_tns -min
puts "=== period ==="
report_clock_min_period
puts "=== checks ==="
report_check_types -max_slew -max_capacitance -max_fanout -violators
puts "=== worst paths ==="
report_checks -path_delay max -format end -group_path_count 5
report_checks -path_delay min -format end -group_path_count 5
report_checks -path_delay max
puts "=== end ==="
