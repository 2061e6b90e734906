# =============================================================================
# nas_lsu.sdc : clock and port constraints of the load-store unit
# =============================================================================
#
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 2500.0

create_clock -name clk -period $clock_period [get_ports clk]

# 1% of the period is held back for clock jitter, which neither the synthesis
# estimate nor the layout's clock tree contains.
set_clock_uncertainty -setup [expr {0.01 * $clock_period}] [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every neighbor (dispatch, AGU, ROB, L1 data cache) launches and captures in
# its own flops on this clock. Outside the block a signal spends the clock to
# output of such a flop, a little steering logic and a wire across the core,
# budgeted at 30% of the period on either side. This leaves 70% for logic
# from an input to a register or from a register to an output, and 40% for a
# path from an input straight to an output.
set input_max_share  0.30
set output_max_share 0.30

# For hold, an input may change as early as the clock to output of the
# neighbor's fastest flop, 2% of the period, and an output is captured by a
# flop at the port with no delay in front of it.
set input_min_share  0.02
set output_min_share 0.0

set inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max [expr {$input_max_share * $clock_period}] $inputs
set_input_delay -clock clk -min [expr {$input_min_share * $clock_period}] $inputs

set_output_delay -clock clk -max [expr {$output_max_share * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {$output_min_share * $clock_period}] [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# A neighbor drives each input through a buffer of strength 2, and each
# output sees such a buffer's input and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 1.0 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The reset input asserts asynchronously and is released through the
# two-stage synchronizer, whose first stage may go metastable by design. No
# path from it is timed. The synchronized reset that leaves the second stage
# is an ordinary register path, timed as recovery and removal once layout has
# built its buffer tree.
set_false_path -from [get_ports rst_n]
