# =============================================================================
# nas_lsu_paths.tcl : named path groups for the timing reports
# =============================================================================
#
# Each group is given as report_checks options on the netlist, whose units are
# kept as modules. The worst path of each group is reported.
#
#   dispatch_d2   launched by the predictor's D2 registers: row rotation,
#                 SQ entry map and FP compare, captured in the LSM and LQ
#   lsm_select    captured by the grant and round-robin registers of the LSM
#   ldpipe_c2_sq  launched by a load pipe's one-hot FP, through the SQ read
#                 and the C2 compare
#   lq_search     captured by the LQ search match registers
#   lq_flags      captured by the LQ marks and flags, coherence flags included
#   lq_oldest     captured by the ordering-flush request registers, behind the
#                 oldest-flag select
#   alloc_flush   from the registered flush to the free lists and counts
#   sit_update    from the store index table's update register, through the
#                 bucket read and ordering, to the ways
#   sit_read      captured by a load pipe's read registers of the table, from
#                 the c1 address through the hash and bucket select
#   sit_choice    launched by those read registers, through the candidate
#                 choice and the filter exemption in c2

set named_paths {
  dispatch_d2  {-from {u_pred/*_d2*}}
  lsm_select   {-to {u_lsm/grant_q* u_lsm/grant_valid_q* u_lsm/last_thread_q*}}
  ldpipe_c2_sq {-from {g_ldpipe*u_ldpipe/c2_fp_q*}}
  lq_search    {-to {u_lq/u_search.match_q*}}
  lq_flags     {-to {u_lq/u_search.g_entry*}}
  lq_oldest    {-to {u_lq/u_ordf.*}}
  alloc_flush  {-from {u_alloc/flush_*f1_q*} -to {u_alloc/*}}
  sit_update   {-from {u_sq/u_sit.upd_*_q*}}
  sit_read     {-to {u_sq/u_sit.g_read*}}
  sit_choice   {-from {u_sq/u_sit.g_read*}}
}
