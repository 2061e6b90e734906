+incdir+rtl/include
rtl/nas_dc_stpipe_slot.v
rtl/nas_dc_stpipe_wq.v
rtl/nas_dc_stpipe.v
dv/dc/sva/nas_dc_stpipe_sva.sv
dv/dc/unit/stpipe/tb_nas_dc_stpipe.sv
