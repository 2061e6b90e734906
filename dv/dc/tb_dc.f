+incdir+dv/dc
+incdir+rtl/include
dv/dc/nas_dc_if.sv
dv/dc/nas_dc_tb_pkg.sv
dv/dc/tb_dc.sv
-f dv/dc/sva/sva.f
