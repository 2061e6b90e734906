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
# Write
# -----------------------------------------------------------------------------
set nas_channel [open $::env(REPORTS_DIR)/nas_signoff.rpt w]
foreach line $nas_lines {
  puts $nas_channel $line
}
close $nas_channel
puts "signoff_report.tcl: wrote $::env(REPORTS_DIR)/nas_signoff.rpt"
