+incdir+rtl/include
rtl/nas_lq_entry.v
rtl/nas_lq_search.v
rtl/nas_lq_coh.v
rtl/nas_lq_ordf.v
rtl/nas_lq.v
dv/sva/nas_lq_sva.sv
dv/unit/lq/tb_nas_lq.sv
