# =============================================================================
# data_pins_only.tcl : reset synchronizer kept whole, reset pins untimed
# =============================================================================

# -----------------------------------------------------------------------------
# Reset synchronizer
# -----------------------------------------------------------------------------
# Timing repair may clone a register of high fanout. A cloned synchronizer
# stage samples the asynchronous reset on its own, so two parts of the design
# could leave reset in different cycles. Both stages are kept as they are, and
# only the net after the last stage is buffered.
set nas_sync_cells [get_cells u_rst_sync/stage*_q*]
if {[llength $nas_sync_cells] != 2} {
  error "data_pins_only.tcl: expected the two synchronizer stages, found [llength $nas_sync_cells]"
}
set_dont_touch $nas_sync_cells

# -----------------------------------------------------------------------------
# Reset pins
# -----------------------------------------------------------------------------
# The synchronized reset reaches some 20,000 asynchronous pins through one
# unbuffered net until the buffering after global placement builds its tree.
# Until reset_pins_timed.tcl turns them back on at the clock tree, recovery
# and removal are not timed and the repairs see data pins only.
set ::sta_recovery_removal_checks_enabled 0
