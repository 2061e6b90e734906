+incdir+rtl/include
rtl/nas_rst_sync.v
rtl/nas_pred_ram.v
rtl/nas_alloc_pick.v
rtl/nas_alloc_room.v
rtl/nas_alloc_count.v
rtl/nas_alloc_free.v
rtl/nas_alloc_tags.v
rtl/nas_alloc_commit.v
rtl/nas_alloc.v
rtl/nas_pred_hint.v
rtl/nas_pred.v
rtl/nas_csr.v
rtl/nas_lsm.v
rtl/nas_lq_entry.v
rtl/nas_lq_search.v
rtl/nas_lq_coh.v
rtl/nas_lq_ordf.v
rtl/nas_lq.v
rtl/nas_ag_add.v
rtl/nas_own_match.v
rtl/nas_ldpipe_ag.v
rtl/nas_ldpipe.v
rtl/nas_sq_hash.v
rtl/nas_sq_search.v
rtl/nas_sq_cmpl.v
rtl/nas_sq_drain.v
rtl/nas_sq_filter.v
rtl/nas_sq_operand.v
rtl/nas_sq_sit.v
rtl/nas_sq.v
rtl/nas_amo_alu.v
rtl/nas_amo_resv.v
rtl/nas_amo_fence.v
rtl/nas_amo_hold.v
rtl/nas_amo_exec.v
rtl/nas_amo.v
rtl/nas_lsu.v
