+define+NAS_NETLIST
+incdir+dv
dv/nas_lsu_if.sv
dv/nas_tb_pkg.sv
dv/tb.sv
