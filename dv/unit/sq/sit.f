+incdir+rtl/include
rtl/nas_alloc_count.v
rtl/nas_sq_hash.v
rtl/nas_sq_sit.v
dv/unit/sq/tb_nas_sq_sit.sv
dv/sva/nas_sq_sit_cov.sv
