+incdir+rtl/include
rtl/nas_alloc_count.v
rtl/nas_amo_alu.v
rtl/nas_amo_resv.v
rtl/nas_amo_fence.v
rtl/nas_amo_hold.v
rtl/nas_amo_exec.v
rtl/nas_amo.v
dv/sva/nas_amo_sva.sv
dv/sva/nas_amo_resv_sva.sv
dv/sva/nas_amo_fence_sva.sv
dv/sva/nas_amo_hold_sva.sv
dv/unit/amo/tb_nas_amo.sv
dv/unit/amo/tb_nas_amo_alu.sv
dv/unit/amo/tb_nas_amo_resv.sv
dv/unit/amo/tb_nas_amo_fence.sv
