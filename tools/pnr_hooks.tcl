# =============================================================================
# pnr_hooks.tcl : laypnr settings sourced before each layout step
# =============================================================================

# Module ports stay as synthesis wrote them, so that every unit of the routed
# netlist can be proved against its RTL alone. The setting is given again at
# each step because each step loads the design afresh.
set_opt_config -keep_module_ports 1

# The drivers of unit outputs are kept. Dead logic removal otherwise strips
# outputs that no other unit reads (the ring ends of the worker chain, unused
# status and step bits, constant fields) and leaves those ports undriven,
# which the unit equivalence jobs refuse. Their nets can still be buffered.
set block [ord::get_db_block]
set top [$block getTopModule]
foreach module [$block getModules] {
  if {$module eq $top} {
    continue
  }
  foreach port [$module getModBTerms] {
    if {[$port getIoType] ne "OUTPUT"} {
      continue
    }
    if {[$port isBusPort]} {
      set bits [[$port getBusPort] getBusPortMembers]
    } else {
      set bits [list $port]
    }
    foreach bit $bits {
      set net [$bit getModNet]
      if {$net eq "NULL"} {
        continue
      }
      foreach pin [$net getITerms] {
        if {[$pin isOutputSignal]} {
          [$pin getInst] setDoNotTouch 1
        }
      }
    }
  }
}
