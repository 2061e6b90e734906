+incdir+rtl/include
rtl/nas_lsm.v
dv/sva/nas_lsm_sva.sv
dv/unit/lsm/tb_nas_lsm.sv
