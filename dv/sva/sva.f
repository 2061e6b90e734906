dv/sva/nas_alloc_sva.sv
dv/sva/nas_alloc_room_sva.sv
dv/sva/nas_lsm_sva.sv
dv/sva/nas_pred_sva.sv
dv/sva/nas_csr_sva.sv
dv/sva/nas_lq_sva.sv
dv/sva/nas_ldpipe_sva.sv
dv/sva/nas_sq_sva.sv
dv/sva/nas_amo_sva.sv
dv/sva/nas_amo_resv_sva.sv
dv/sva/nas_amo_fence_sva.sv
dv/sva/nas_amo_hold_sva.sv
dv/sva/nas_lsu_sva.sv
dv/sva/nas_lsu_bucket_sva.sv
dv/sva/nas_lsu_cov.sv
dv/sva/nas_ldpipe_cov.sv
dv/sva/nas_ldpipe_ag_cov.sv
dv/sva/nas_lsm_cov.sv
dv/sva/nas_lq_search_cov.sv
dv/sva/nas_lq_coh_cov.sv
dv/sva/nas_alloc_room_cov.sv
dv/sva/nas_sq_cov.sv
dv/sva/nas_sq_sit_cov.sv
dv/sva/nas_sq_operand_cov.sv
dv/sva/nas_sq_drain_cov.sv
dv/sva/nas_amo_exec_cov.sv
dv/sva/nas_amo_fence_cov.sv
dv/sva/nas_hint_cov.sv
dv/sva/nas_pred_hint_cov.sv
