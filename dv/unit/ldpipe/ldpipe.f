+incdir+rtl/include
rtl/nas_ag_add.v
rtl/nas_own_match.v
rtl/nas_ldpipe_ag.v
rtl/nas_ldpipe.v
dv/sva/nas_ldpipe_sva.sv
dv/unit/ldpipe/tb_nas_ldpipe.sv
