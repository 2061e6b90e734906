# =============================================================================
# data_pins_only.tcl : leave reset pins untimed before the reset tree
# =============================================================================

# The synchronized reset reaches some 40,000 asynchronous pins through one
# unbuffered net until the buffering after global placement builds its tree.
# Until reset_pins_timed.tcl turns them back on at the clock tree, recovery
# and removal are not timed and the repairs see data pins only.
set ::sta_recovery_removal_checks_enabled 0
