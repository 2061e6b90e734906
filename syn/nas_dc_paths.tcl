# =============================================================================
# nas_dc_paths.tcl : named path groups of the L1 data cache
# =============================================================================
#
# Each group is given as report_checks options on the netlist, whose units are
# kept as modules. The worst path of each group is reported.
#
#   load_request  from the load-request ports, late in their cycle, through
#                 the tag write multiplexer to the tag macros and the L0 flops
#   tag_bank      launched by the tag macros of load copies 0 and 1, through
#                 the way compare and the bank request, captured in the data
#                 unit (bank macros, load turn and refusal counters)
#   bank_load     launched by the bank macros, through the bank and word
#                 select, to the load response ports
#   wq_merge      captured by the write queue, from the S1 registers and the
#                 copy-2 tags through the drain's hit and the tail merge
#   mshr_alloc    captured by the MSHR entries and the allocation pointer,
#                 through the line match, the victim choice and the turn
#   state_inv     to the invalidation port, through the S1 decision and the
#                 state port

set named_paths {
  load_request {-from {l1ld_req_*}}
  tag_bank     {-from {u_tag/g_copy?0?.*u_macro u_tag/g_copy?1?.*u_macro} -to {u_data/*}}
  bank_load    {-from {u_data/*u_macro} -to {l1ld_resp_*}}
  wq_merge     {-from {u_stp/s1_* u_tag/g_copy?2?.*u_macro} -to {u_stp/u_wq.*}}
  mshr_alloc   {-to {u_mshr/g_entry*.u_entry.* u_mshr/turn_pointer_q*}}
  state_inv    {-to {l1inv_*}}
}
