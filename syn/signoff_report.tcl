# =============================================================================
# signoff_report.tcl : routed figures for syn/pnr_report.py
# =============================================================================

# Runs after the flow's final timing on extracted wires. Every figure goes on
# a line of its own as NAME VALUE, with times in the libraries' unit.

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
proc nas_worst_slack {args} {
  set worst ""
  foreach path_end [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return none
  }
  return [format %.1f $worst]
}

proc nas_failing_ends {args} {
  set paths [find_timing_paths {*}$args -slack_max 0 -group_path_count 1000000 \
               -endpoint_path_count 1 -unique_paths_to_endpoint]
  return [llength $paths]
}

proc nas_total_power {corner} {
  sta::redirect_string_begin
  report_power -corner $corner
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^\s*Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)} $line -> internal switching leakage total]} {
      return [list $internal $switching $leakage $total]
    }
  }
  return {none none none none}
}

# -----------------------------------------------------------------------------
# Timing at each corner
# -----------------------------------------------------------------------------
set nas_lines [list]
lappend nas_lines "time_unit [sta::unit_scaled_suffix time]"
lappend nas_lines "power_unit W"

set nas_async_pins [all_registers -async_pins]
lappend nas_lines "async_pins [llength $nas_async_pins]"

foreach corner $::env(CORNERS) {
  lappend nas_lines "setup_slack $corner [nas_worst_slack -path_delay max -corner $corner]"
  lappend nas_lines "hold_slack $corner [nas_worst_slack -path_delay min -corner $corner]"
  lappend nas_lines "recovery_slack $corner [nas_worst_slack -path_delay max -corner $corner -to $nas_async_pins]"
  lappend nas_lines "removal_slack $corner [nas_worst_slack -path_delay min -corner $corner -to $nas_async_pins]"
  lappend nas_lines "setup_failing_ends $corner [nas_failing_ends -path_delay max -corner $corner]"
  lappend nas_lines "hold_failing_ends $corner [nas_failing_ends -path_delay min -corner $corner]"
  lappend nas_lines "power $corner [nas_total_power $corner]"
}

# -----------------------------------------------------------------------------
# Cells and routed nets
# -----------------------------------------------------------------------------
set nas_block [ord::get_db_block]

set nas_cells 0
set nas_macros 0
set nas_physical 0
foreach inst [$nas_block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr nas_macros
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    incr nas_physical
  } else {
    incr nas_cells
  }
}
lappend nas_lines "cells $nas_cells"
lappend nas_lines "macros $nas_macros"
lappend nas_lines "physical_cells $nas_physical"

# A signal net with two or more pins must carry wire.
set nas_nets 0
set nas_routed 0
foreach net [$nas_block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nas_nets
  if {[$net getWire] ne "NULL"} {
    incr nas_routed
  }
}
lappend nas_lines "signal_nets $nas_nets"
lappend nas_lines "routed_nets $nas_routed"

# -----------------------------------------------------------------------------
# Reset tree
# -----------------------------------------------------------------------------
# Walks from the synchronizer's last stage through buffers and inverters and
# counts what the tree reaches.
set nas_sync [get_cells -quiet u_rst_sync/stage2_q*]
if {[llength $nas_sync] != 1} {
  error "signoff_report.tcl: the reset synchronizer's last stage is not found"
}
set nas_sync [$nas_block findInst [get_full_name $nas_sync]]
set nas_frontier [list]
foreach iterm [$nas_sync getITerms] {
  if {[$iterm isOutputSignal] && [$iterm getNet] ne "NULL"} {
    lappend nas_frontier [$iterm getNet]
  }
}
set nas_levels 0
set nas_tree_cells 0
set nas_tree_pins 0
set nas_tree_other 0
while {[llength $nas_frontier] > 0} {
  set nas_next [list]
  foreach net $nas_frontier {
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        continue
      }
      set load [$iterm getInst]
      if {[regexp {^(BUF|INV|HB|CKINV)} [[$load getMaster] getName]]} {
        incr nas_tree_cells
        foreach output [$load getITerms] {
          if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
            lappend nas_next [$output getNet]
          }
        }
      } elseif {[[$iterm getMTerm] getName] in {RESETN SETN}} {
        incr nas_tree_pins
      } else {
        incr nas_tree_other
      }
    }
  }
  if {[llength $nas_next] > 0} {
    incr nas_levels
  }
  set nas_frontier $nas_next
}
lappend nas_lines "reset_tree_cells $nas_tree_cells"
lappend nas_lines "reset_tree_levels $nas_levels"
lappend nas_lines "reset_tree_async_pins $nas_tree_pins"
lappend nas_lines "reset_tree_other_loads $nas_tree_other"

# -----------------------------------------------------------------------------
# Write
# -----------------------------------------------------------------------------
set nas_channel [open $::env(REPORTS_DIR)/nas_signoff.rpt w]
foreach line $nas_lines {
  puts $nas_channel $line
}
close $nas_channel
puts "signoff_report.tcl: wrote $::env(REPORTS_DIR)/nas_signoff.rpt"
