# =============================================================================
# synth.tcl : gatesyn synthesis with kept units and timing reports
# =============================================================================
#
# Run as `gatesyn tools/synth.tcl NAME=VALUE ..` (see SYNTH_CMD in tools.mk).

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
array set arg {
  top      ""
  flist    ""
  sdc      ""
  paths    ""
  out      ""
  threads  1
  libs     ""
  lefs     ""
  dont_use ""
  keep     ""
  reset    ""
  figures  ""
  stages   ""
  effort   medium
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value] || ![info exists arg($name)]} {
    puts stderr "synth.tcl: unknown argument '$word'"
    exit 2
  }
  set arg($name) $value
}
foreach name {top flist sdc paths out libs} {
  if {$arg($name) eq ""} {
    puts stderr "synth.tcl: argument $name is missing"
    exit 2
  }
}
file mkdir $arg(out)

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
# Takes +incdir+, -f and one source a line, with // comments.
proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes $dir
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested sources includes
    } elseif {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      error "synth.tcl: unhandled option '$line' in $path"
    } else {
      lappend sources $line
    }
  }
}

set sources  [list]
set includes [list]
read_file_list $arg(flist) sources includes

# -----------------------------------------------------------------------------
# Libraries, technology and design
# -----------------------------------------------------------------------------
set_thread_count $arg(threads)

# The first library sets the time unit, so the macro libraries come last.
read_liberty -dont_use $arg(dont_use) {*}$arg(libs)
if {$arg(lefs) ne ""} {
  read_lef {*}$arg(lefs)
}

set rtl_options [list -top $arg(top)]
foreach dir $includes {
  lappend rtl_options -include $dir
}
read_rtl {*}$rtl_options $sources

# Units stay modules, so cells, area and path ends can be given per unit.
if {$arg(keep) ne ""} {
  set_keep_hierarchy {*}$arg(keep)
}

if {$arg(reset) ne ""} {
  set_reset_inputs $arg(reset)
}
if {$arg(figures) ne ""} {
  set_layout_estimate -figures $arg(figures)
}

# Registers store the value of the source, for the equivalence check.
set_design_rules -same_polarity

read_sdc $arg(sdc)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The inner stages guide the equivalence checker through this netlist.
set synth_options [list -effort $arg(effort)]
if {$arg(stages) ne ""} {
  lappend synth_options -stages $arg(stages)
}
synthesize {*}$synth_options
write_netlist $arg(out)/$arg(top).v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_results          > $arg(out)/results.rpt
report_worst_slack -max > $arg(out)/worst_slack.rpt
report_cell_usage       > $arg(out)/cell_usage.rpt
report_design_area      > $arg(out)/area.rpt
report_memories         > $arg(out)/memories.rpt
report_estimate         > $arg(out)/estimate.rpt
report_check_types      > $arg(out)/check_types.rpt
# The reset tree is built in layout, so before placement only data pins are
# timed: path reports leave out asynchronous set and clear pins.
set data_ends [concat [delete_from_list [all_registers -data_pins] [all_registers -async_pins]] \
                      [all_outputs]]
report_checks -to $data_ends -path_count 10 -digits 1 > $arg(out)/worst_paths.rpt

# every timed data endpoint, one line each
report_checks -to $data_ends -path_count 10000000 -format end -digits 1 > $arg(out)/endpoints.rpt

# One report for each named path group of the design. A group whose cells
# are not found stops the run, since the report would fall back to the whole
# design.
source $arg(paths)
set names [open $arg(out)/named_paths.txt w]
foreach {name options} $named_paths {
  foreach {option patterns} $options {
    set found [concat [get_cells -quiet $patterns] [get_ports -quiet $patterns]]
    if {[llength $found] == 0} {
      puts stderr "synth.tcl: path group $name: $option $patterns names nothing"
      exit 1
    }
  }
  puts $names $name
  report_checks {*}$options -path_count 1 -digits 1 > $arg(out)/path_$name.rpt
}
close $names
