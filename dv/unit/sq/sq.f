+incdir+rtl/include
rtl/nas_sq_hash.v
rtl/nas_sq_filter.v
rtl/nas_sq_search.v
rtl/nas_sq_cmpl.v
rtl/nas_sq_drain.v
rtl/nas_sq_operand.v
rtl/nas_alloc_count.v
rtl/nas_sq_sit.v
rtl/nas_ag_add.v
rtl/nas_own_match.v
rtl/nas_sq.v
dv/sva/nas_sq_sva.sv
dv/unit/sq/tb_nas_sq.sv
