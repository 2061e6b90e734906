+incdir+rtl/include
rtl/sim/fakeram7_2048x39.v
rtl/nas_pred_ram.v
rtl/nas_pred_hint.v
rtl/nas_pred.v
dv/sva/nas_pred_sva.sv
dv/unit/pred/tb_nas_pred.sv
