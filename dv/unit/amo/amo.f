+incdir+rtl/include
rtl/nas_amo.v
dv/sva/nas_amo_sva.sv
dv/unit/amo/tb_nas_amo.sv
