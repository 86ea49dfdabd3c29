# =============================================================================
# pnr_timing.tcl : laypnr sign-off figures of a routed layout
# =============================================================================

# Usage: laypnr -exit tools/pnr_timing.tcl, with RESULTS_DIR, PLATFORM_DIR,
# WC_LIB_FILES, BC_LIB_FILES, NETLIST_OUT and SDC_OUT in the environment

proc figure {name value} {
  puts [format "figure %-22s %s" $name $value]
}

# =============================================================================
# Design and parasitics
# =============================================================================

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db -hier $::env(RESULTS_DIR)/5_route.odb
read_sdc $::env(RESULTS_DIR)/5_route.sdc
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
extract_parasitics -for_timing -ext_model_file $::env(PLATFORM_DIR)/rcx_patterns.rules

set block [ord::get_db_block]

# =============================================================================
# Cells and area
# =============================================================================

# Taps and fillers have no signal pin
set physical_masters [dict create]
set logic_cells 0
set all_cells 0
set macros 0
foreach inst [$block getInsts] {
  incr all_cells
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  }
  set signal 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      set signal 1
      break
    }
  }
  if {$signal} {
    incr logic_cells
  } else {
    dict set physical_masters [$master getName] 1
  }
}

set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

# =============================================================================
# Routing
# =============================================================================

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set wiring_faults [check_wiring]

set drc_file $::env(RESULTS_DIR)/final_drc.rpt
drt::check_drc -output_file $drc_file
set drc_count 0
set channel [open $drc_file r]
foreach line [split [read $channel] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc_count
  }
}
close $channel

# =============================================================================
# Timing
# =============================================================================

puts "=== setup ==="
report_checks -path_delay max -format end -group_path_count 5
report_checks -path_delay max
puts "=== hold ==="
report_checks -path_delay min -format end -group_path_count 5
report_checks -path_delay min
puts "=== limits ==="
report_check_types -max_slew -max_capacitance -max_fanout -violators

# =============================================================================
# Routed netlist
# =============================================================================

write_verilog -remove_cells [dict keys $physical_masters] $::env(NETLIST_OUT)

# =============================================================================
# Constraints
# =============================================================================

# The constraints as the timer holds them, one port to a line, for the
# clock, port delay and exception checks of check_pnr.py. The check comes
# after the timing reports, which print the warnings of the libraries.
write_sdc -no_timestamp $::env(SDC_OUT)
puts "=== ports ==="
foreach port [get_ports *] {
  puts "port [get_full_name $port] [get_property $port direction]"
}
puts "=== constraints ==="
check_setup -verbose

# =============================================================================
# Figures
# =============================================================================

puts "=== figures ==="
figure cells_logic $logic_cells
figure cells_all $all_cells
figure macros $macros
figure core_area_um2 [format %.1f $core_area]
figure die_area_um2 [format %.1f $die_area]
figure unrouted_nets $unrouted
figure wiring_faults $wiring_faults
figure drc_violations $drc_count
foreach corner {WC BC} {
  figure setup_ws_${corner}_ps [format %.1f [worst_slack -max -corner $corner]]
  figure hold_ws_${corner}_ps [format %.1f [worst_slack -min -corner $corner]]
  figure setup_tns_${corner}_ps [format %.1f [total_negative_slack -max -corner $corner]]
  figure hold_tns_${corner}_ps [format %.1f [total_negative_slack -min -corner $corner]]
}
figure slew_violations [sta::max_slew_violation_count]
figure cap_violations [sta::max_capacitance_violation_count]
puts "=== end ==="
