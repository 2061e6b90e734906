# =============================================================================
# nas_dc.sdc : clock and port constraints of the L1 data cache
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
# Port groups
# -----------------------------------------------------------------------------
set load_inputs   [get_ports {l1ld_req_valid* l1ld_req_addr* l1ld_req_thread* l1ld_req_lock*}]
set drain_inputs  [get_ports {l1dr_req_valid l1dr_req_thread* l1dr_req_kind* l1dr_req_addr*
                              l1dr_req_data* l1dr_req_mask*}]
set core_outputs  [get_ports {l1ld_resp_* l1fill_* l1dr_req_ready l1dr_resp_* l1inv_*}]
set link_inputs   [get_ports {link_a_ready link_b_valid link_b_line* link_b_cap link_c_ready
                              link_d_valid link_d_kind link_d_mshr* link_d_wb* link_d_unique
                              link_d_sink* link_d_has_data link_d_beat link_d_data* link_e_ready}]
set link_outputs  [get_ports {link_a_valid link_a_line* link_a_grow* link_a_mshr* link_b_ready
                              link_c_valid link_c_kind link_c_line* link_c_held* link_c_left*
                              link_c_has_data link_c_beat link_c_data* link_c_wb* link_d_ready
                              link_e_valid link_e_sink*}]
set reset_input   [get_ports rst_n]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A registered neighbor launches and captures in its own flops on this clock.
# Outside the block a signal spends the clock to output of such a flop, a
# little steering logic and a wire, budgeted at 30% of the period on either
# side, as in the load-store unit's constraints. The core-side outputs and
# every link channel are timed this way.
set neighbor_max_share 0.30

# The LSU's requests arrive late. It reads the load address out of its load
# queue through the registered grant in c1 and steers the atomics unit's
# locked load onto port 0, and it picks the drain offer out of its store
# queue through a registered one-hot select and the same steering. Its
# constraints allow that logic 70% of the period before the port, so the
# load-request and drain inputs get 70% as input delay. That leaves 30% for
# the set index through the address multiplexers to the tag macros and for
# the request flops of L0 and S0.
set request_max_share  0.70

# For hold, an input may change as early as the clock to output of the
# neighbor's fastest flop, 2% of the period, and an output is captured by a
# flop at the port with no delay in front of it.
set input_min_share    0.02
set output_min_share   0.0

set neighbor_max [expr {$neighbor_max_share * $clock_period}]
set request_max  [expr {$request_max_share  * $clock_period}]
set input_min    [expr {$input_min_share    * $clock_period}]
set output_min   [expr {$output_min_share   * $clock_period}]

# load request
set_input_delay  -clock clk -max $request_max  $load_inputs
set_input_delay  -clock clk -min $input_min    $load_inputs

# drain request
set_input_delay  -clock clk -max $request_max  $drain_inputs
set_input_delay  -clock clk -min $input_min    $drain_inputs

# core-side outputs
set_output_delay -clock clk -max $neighbor_max $core_outputs
set_output_delay -clock clk -min $output_min   $core_outputs

# link
set_input_delay  -clock clk -max $neighbor_max $link_inputs
set_input_delay  -clock clk -min $input_min    $link_inputs
set_output_delay -clock clk -max $neighbor_max $link_outputs
set_output_delay -clock clk -min $output_min   $link_outputs

# reset
set_input_delay  -clock clk -max $neighbor_max $reset_input
set_input_delay  -clock clk -min $input_min    $reset_input

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# A neighbor drives each input through a buffer of strength 2, and each
# output sees such a buffer's input and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 1.0 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The reset input asserts asynchronously and is released through the
# two-stage synchronizer, whose first stage may go metastable by design. No
# path from it is timed. The synchronized reset that leaves the second stage
# reaches the asynchronous pins of the cache's control flops, which are timed
# as recovery and removal once layout has built its buffer tree; before
# placement only data pins are timed.
set_false_path -from $reset_input
