dv/sva/nas_alloc_sva.sv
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
