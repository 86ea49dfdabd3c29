# =============================================================================
# synth.tcl : gatesyn synthesis of dzg_tdec with reports
# =============================================================================

# Usage: gatesyn tools/synth.tcl OUT_DIR FILE_LIST SDC THREADS DONT_USE KEEP LIB..
# KEEP lists the modules that stay apart, or is empty for a flat netlist.
# Liberty files come in the order given, macros last. SYN_TOP in the
# environment names the top module, dzg_tdec when it is not set.

# =============================================================================
# Arguments
# =============================================================================

lassign $argv out_dir file_list sdc_file thread_count dont_use keep_modules
set lib_files [lrange $argv 6 end]
set top dzg_tdec
if {[info exists ::env(SYN_TOP)] && $::env(SYN_TOP) ne ""} {
  set top $::env(SYN_TOP)
}

# =============================================================================
# File list
# =============================================================================

# Reads +define+ and nested -f lines, the only forms the project lists use
proc read_file_list {path sources_var defines_var} {
  upvar $sources_var sources
  upvar $defines_var defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+define+*" $line]} {
      foreach item [lrange [split $line "+"] 2 end] {
        if {$item ne ""} {
          lappend defines $item
        }
      }
    } elseif {[string match "-f *" $line]} {
      read_file_list [string trim [string range $line 3 end]] sources defines
    } else {
      lappend sources $line
    }
  }
}

set sources {}
set defines {}
read_file_list $file_list sources defines

# =============================================================================
# Libraries and design
# =============================================================================

set_thread_count $thread_count

foreach lib $lib_files {
  read_liberty $lib
}
set_dont_use $dont_use

set read_options [list -top $top]
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options {*}$sources

# Kept units have the ports of the text, so each can be proved on its own
if {[llength $keep_modules] > 0} {
  set_keep_hierarchy -ports {*}$keep_modules
}

# Keep register polarity so that equivalence pairs registers by name
set_design_rules -same_polarity

link_design $top
read_sdc $sdc_file

# =============================================================================
# Synthesis
# =============================================================================

synthesize -stages $out_dir/stages

# =============================================================================
# Reports
# =============================================================================

proc section {title} {
  puts "=== $title ==="
}

# Register or port name without bit indexes, worker number or cell tag
proc endpoint_group {name} {
  regsub {\$_[A-Z0-9_]+_/[A-Z]+$} $name {} name
  regsub {/[A-Z]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

write_netlist $out_dir/$top.v
if {[llength $keep_modules] > 0} {
  write_netlist -flat -paths $out_dir/${top}_flat.v
}

section results
report_results
section memories
report_memories
section area
report_design_area

# Failing ends by group, worst first
set group_worst [dict create]
set group_count [dict create]
set group_pin [dict create]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack >= 0} {
    continue
  }
  set group [endpoint_group [get_full_name $pin]]
  dict incr group_count $group
  if {![dict exists $group_worst $group] || $slack < [dict get $group_worst $group]} {
    dict set group_worst $group $slack
    dict set group_pin $group $pin
  }
}
set groups [lsort -real -stride 2 -index 1 [dict get $group_worst]]

section groups
foreach {group slack} $groups {
  puts [format "%10.1f %6d %s" $slack [dict get $group_count $group] $group]
}

section endpoints
report_checks -path_count 400 -format end

section paths
set shown 0
foreach {group slack} $groups {
  if {$shown == 20} {
    break
  }
  report_checks -to [dict get $group_pin $group]
  incr shown
}

section estimate
report_estimate -path_count 4
section cells
report_cell_usage -flat
section end
