# =============================================================================
# reset_pins_timed.tcl : time recovery and removal from the clock tree on
# =============================================================================

# The flow writes the setting of data_pins_only.tcl into the SDC that it
# hands on, so it is turned back on here and carried to the later stages the
# same way.
set ::sta_recovery_removal_checks_enabled 1
