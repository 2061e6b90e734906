+incdir+rtl/include
rtl/nas_dc_mshr_entry.v
rtl/nas_dc_mshr_pick.v
rtl/nas_dc_mshr_victim.v
rtl/nas_dc_mshr.v
dv/dc/sva/nas_dc_mshr_sva.sv
dv/dc/unit/mshr/tb_nas_dc_mshr.sv
